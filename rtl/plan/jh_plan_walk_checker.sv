// Assertions on the plan walk: index bounds, examination and the frame-ended range queue.
module jh_plan_walk_checker
  import jh_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,
    input logic dp_hold,

    input logic                    examine,
    input logic                    drain_stop,
    input logic                    cur_valid_q,
    input logic [PLAN_COUNT_W-1:0] cur_idx_q,
    input logic [PLAN_COUNT_W-1:0] cur_count_q,
    input logic [             2:0] range_count_q,
    input logic                    range_push_a,
    input logic                    range_push_b
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); p_walk_bound :
  assert property (cur_valid_q |-> cur_idx_q <= cur_count_q)
  else $error("walk index past the entry count");
  p_examine_not_stopping :
  assert property (!(examine && drain_stop))
  else $error("entry examined in the cycle its bank stops draining");
  p_examine_running :
  assert property (examine |-> !dp_hold)
  else $error("entry examined while the datapath is held");
  p_range_room :
  assert property (range_count_q + 3'(range_push_a) + 3'(range_push_b) <= 3'd4)
  else $error("frame-ended range queue overflow");

endmodule

bind jh_plan_walk jh_plan_walk_checker u_walk_checker (.*);
