// Handshake rules of the host port and the plan window, bound to jh_host.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_host_checker
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic host_plan_win_valid,
    input logic plan_host_win_valid,
    input logic axil_all_write,
    input logic axil_regs_read,
    input logic regs_refresh_time_apply,
    input logic [TICK_W-1:0] regs_all_time_offset,
    input logic host_tbg_clear
);

  logic [PLAN_WIN_LATENCY-1:0] win_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_issued_q <= '0;
    end else begin
      win_issued_q <= {win_issued_q[PLAN_WIN_LATENCY-2:0], host_plan_win_valid};
    end
  end

  // AXI4-LITE RESPONSES
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});
  a_no_read_behind_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> !s_axil_arready);
  // A read is performed in the cycle after its address is taken, unless the
  // merged word of a partial window write holds the window port then.
  a_read_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready |=> axil_regs_read || host_plan_win_valid);
  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10});

  // NOTHING ACCEPTED IN RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // PLAN WINDOW
  a_win_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_host_win_valid == win_issued_q[PLAN_WIN_LATENCY-1]);

  // HOST TIME
  // The new offset goes to the plan's copy two cycles after the TIME_HI write, and no register
  // write may take the copy port in that cycle.
  a_time_apply_alone :
  assert property (@(posedge clk) disable iff (!rst_n) regs_refresh_time_apply |-> !axil_all_write);

  // The generator's start tick is formed over the START write and the cycle after it, with
  // one time offset. The clear pulse follows those two cycles.
  a_start_offset_steady :
  assert property (@(posedge clk) disable iff (!rst_n) host_tbg_clear |-> $past(
      regs_all_time_offset
  ) == $past(
      regs_all_time_offset, 2
  ));

endmodule

bind jh_host jh_host_checker u_jh_host_checker (.*);
