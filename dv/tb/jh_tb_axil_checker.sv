// AXI4-Lite protocol checker for the host port.
module jh_tb_axil_checker
  import jh_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     awvalid,
    input logic                     awready,
    input logic [  AXIL_ADDR_W-1:0] awaddr,
    input logic [              2:0] awprot,
    input logic                     wvalid,
    input logic                     wready,
    input logic [  AXIL_DATA_W-1:0] wdata,
    input logic [AXIL_DATA_W/8-1:0] wstrb,
    input logic                     bvalid,
    input logic                     bready,
    input logic [              1:0] bresp,
    input logic                     arvalid,
    input logic                     arready,
    input logic [  AXIL_ADDR_W-1:0] araddr,
    input logic [              2:0] arprot,
    input logic                     rvalid,
    input logic                     rready,
    input logic [  AXIL_DATA_W-1:0] rdata,
    input logic [              1:0] rresp
);

  localparam int RELEASE_CYCLES = 2;  // cycles of the synchronous reset release

  // OUTSTANDING TRANSFERS
  logic [1:0] release_count_q;
  int unsigned aw_count_q;
  int unsigned w_count_q;
  int unsigned b_count_q;
  int unsigned ar_count_q;
  int unsigned r_count_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic accepting;

  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;
  assign accepting = rst_n && release_count_q == RELEASE_CYCLES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q <= '0;
      aw_count_q <= 0;
      w_count_q <= 0;
      b_count_q <= 0;
      ar_count_q <= 0;
      r_count_q <= 0;
    end else begin
      if (release_count_q != RELEASE_CYCLES) release_count_q <= release_count_q + 1'b1;
      aw_count_q <= aw_count_q + aw_fire;
      w_count_q  <= w_count_q + w_fire;
      b_count_q  <= b_count_q + b_fire;
      ar_count_q <= ar_count_q + ar_fire;
      r_count_q  <= r_count_q + r_fire;
    end
  end

  // NO TRANSFER IN RESET OR ITS RELEASE
  always @(posedge clk) begin
    if (!accepting && (aw_fire || w_fire || ar_fire))
      jh_tb_pkg::tb_fail("AXI4-Lite transfer accepted in reset or during its release");
    if (!rst_n && (bvalid || rvalid)) jh_tb_pkg::tb_fail("AXI4-Lite response valid in reset");
  end

  // RESPONSES FOLLOW REQUESTS
  always @(posedge clk) begin
    if (rst_n) begin
      if (bvalid && (b_count_q >= aw_count_q || b_count_q >= w_count_q))
        jh_tb_pkg::tb_fail("AXI4-Lite write response without an accepted address and data");
      if (rvalid && r_count_q >= ar_count_q)
        jh_tb_pkg::tb_fail("AXI4-Lite read response without an accepted address");
      if (bvalid && bresp != 2'b00 && bresp != 2'b10)
        jh_tb_pkg::tb_fail($sformatf(
                           "AXI4-Lite write response %0d is neither OKAY nor SLVERR", bresp));
      if (rvalid && rresp != 2'b00 && rresp != 2'b10)
        jh_tb_pkg::tb_fail($sformatf("AXI4-Lite read response %0d is neither OKAY nor SLVERR", rresp
                           ));
    end
  end

  // HANDSHAKE STABILITY
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready, awready, wready, arready, bvalid, rvalid}
  ))
  else jh_tb_pkg::tb_fail("AXI4-Lite handshake signal unknown");

  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awprot
  ))
  else jh_tb_pkg::tb_fail("AXI4-Lite write address changed or withdrawn before awready");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else jh_tb_pkg::tb_fail("AXI4-Lite write data changed or withdrawn before wready");

  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arprot
  ))
  else jh_tb_pkg::tb_fail("AXI4-Lite read address changed or withdrawn before arready");

  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else jh_tb_pkg::tb_fail("AXI4-Lite write response changed or withdrawn before bready");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else jh_tb_pkg::tb_fail("AXI4-Lite read response changed or withdrawn before rready");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown(rdata))
  else jh_tb_pkg::tb_fail("AXI4-Lite read data unknown");

endmodule
