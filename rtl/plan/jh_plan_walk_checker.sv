// Assertions on the plan walk: indices, examination, waiting frames and the range queue.
module jh_plan_walk_checker
  import jh_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,
    input logic dp_hold,

    input logic                    examine,
    input logic                    drain_stop,
    input logic                    strobe_accept,
    input logic                    cur_valid_q,
    input logic                    nxt_valid_q,
    input logic                    later_valid_q,
    input logic [PLAN_COUNT_W-1:0] cur_idx_q,
    input logic [PLAN_COUNT_W-1:0] cur_count_q,
    input logic [             2:0] range_count_q,
    input logic                    range_push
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
  assert property (range_count_q + 3'(range_push) <= 3'd4)
  else $error("frame-ended range queue overflow");
  p_waiting_order :
  assert property (later_valid_q |-> nxt_valid_q)
  else $error("second waiting frame without a first");
  // Holds at full size, where the walk of a frame ends within 10,945 cycles of the next strobe.
  p_waiting_bound :
  assert property (strobe_accept |-> !later_valid_q)
  else $error("strobe accepted with two frames waiting behind the walk");

endmodule

bind jh_plan_walk jh_plan_walk_checker u_walk_checker (.*);
