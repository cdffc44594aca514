// Free count and report latency of the page reservation, bound to jh_out_reserve.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_out_reserve_checker
  import jh_pkg::*;
  import jh_out_pkg::*;
#(
    parameter int NUM_PAGES = OUT_PAGES
) (
    input logic clk,
    input logic rst_n,
    input logic plan_all_arm_valid,
    input logic out_report_valid,
    input logic [FREE_W-1:0] free_q
);

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_q) <= NUM_PAGES);
  a_reserve_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_all_arm_valid |-> ##OUT_RESERVE_LATENCY out_report_valid);

endmodule

bind jh_out_reserve jh_out_reserve_checker #(.NUM_PAGES(NUM_PAGES)) u_jh_out_reserve_checker (.*);
