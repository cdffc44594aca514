// AXI4-Stream protocol checker for the soft-bit and record streams.
module jh_tb_axis_checker
  import jh_pkg::*;
#(
    parameter string NAME = "stream",
    parameter bit PACKETS = 1'b0  // soft-bit framing: descriptor first, tkeep on the last beat
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tvalid,
    input logic                   tready,
    input logic [     AXIS_W-1:0] tdata,
    input logic [AXIS_KEEP_W-1:0] tkeep,
    input logic                   tlast,
    input logic                   tuser
);

  logic fire;
  logic in_packet_q;

  assign fire = tvalid && tready;

  // PACKET FRAMING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (fire) begin
      in_packet_q <= !tlast;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && tvalid) jh_tb_pkg::tb_fail($sformatf("%s: tvalid in reset", NAME));
    if (rst_n && PACKETS && fire) begin
      if (tuser && in_packet_q)
        jh_tb_pkg::tb_fail($sformatf("%s: descriptor before the previous packet ended", NAME));
      if (!tuser && !in_packet_q)
        jh_tb_pkg::tb_fail($sformatf("%s: packet does not begin with a descriptor", NAME));
      if (!tuser && !tlast && tkeep != '1)
        jh_tb_pkg::tb_fail($sformatf("%s: tkeep 0x%04h before the last beat", NAME, tkeep));
      if (!tuser && tlast && (tkeep == '0 || (tkeep & (tkeep + 1'b1)) != '0))
        jh_tb_pkg::tb_fail($sformatf(
                           "%s: last beat tkeep 0x%04h does not run from byte 0", NAME, tkeep));
      if (tuser && !tlast && tkeep != '1)
        jh_tb_pkg::tb_fail($sformatf(
                           "%s: descriptor tkeep 0x%04h with LLR beats to follow", NAME, tkeep));
    end
    if (rst_n && !PACKETS && tvalid && !tlast)
      jh_tb_pkg::tb_fail($sformatf("%s: record beat without tlast", NAME));
  end

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, tready}))
  else jh_tb_pkg::tb_fail($sformatf("%s: tvalid or tready unknown", NAME));

  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tlast}
  ) && (!PACKETS || !$isunknown(
      {tkeep, tuser}
  )))
  else jh_tb_pkg::tb_fail($sformatf("%s: beat unknown while tvalid", NAME));

  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ) && (!PACKETS || ($stable(
      tkeep
  ) && $stable(
      tuser
  ))))
  else jh_tb_pkg::tb_fail($sformatf("%s: beat changed or withdrawn before tready", NAME));

endmodule
