// Assertions on the plan unit: window latency, walk bounds, context ownership and arming lead.
module jh_plan_checker
  import jh_pkg::*;
#(
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int ARM_MIN_LEAD_TICKS = ARM_MIN_LEAD
) (
    // verilator lint_off UNUSEDSIGNAL
    // A checker reads only the fields that its properties name.
    input logic clk,
    input logic rst_n,
    input logic dp_rst_n,

    input logic host_plan_win_valid,
    input logic plan_host_win_valid,
    input logic win1_valid_q,
    input logic win1_read_q,
    input logic win1_write_q,
    input logic win1_commit_q,
    input logic host_bank,
    input logic [1:0] engine_owns,

    input logic                    examine,
    input logic                    drain_stop,
    input logic                    arm_now,
    input logic [       CTX_W-1:0] free_ctx,
    input logic [NUM_CONTEXTS-1:0] held_q,
    input logic                    cur_valid_q,
    input logic [PLAN_COUNT_W-1:0] cur_idx_q,
    input logic [PLAN_COUNT_W-1:0] cur_count_q,
    input logic [             2:0] range_count_q,
    input logic                    range_push_a,
    input logic                    range_push_b,

    input logic                   plan_all_arm_valid,
    input jh_arm_t                plan_all_arm,
    input logic      [TICK_W-1:0] plan_all_tick,
    input logic                   plan_report_sched_valid,
    input jh_sched_t              plan_report_sched
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // WINDOW
  p_window_latency :
  assert property (host_plan_win_valid |-> ##PLAN_WIN_LATENCY plan_host_win_valid)
  else $error("plan window response late or missing");
  p_window_response :
  assert property (plan_host_win_valid |-> $past(host_plan_win_valid, PLAN_WIN_LATENCY))
  else $error("plan window response without a request");
  p_host_bank_free :
  assert property (win1_valid_q && (win1_read_q || win1_write_q || win1_commit_q) |->
                   !engine_owns[host_bank])
  else $error("host access to the bank the walk reads");

  // WALK
  p_walk_bound :
  assert property (cur_valid_q |-> cur_idx_q <= cur_count_q)
  else $error("walk index past the entry count");
  p_examine_not_stopping :
  assert property (!(examine && drain_stop))
  else $error("entry examined in the cycle its bank stops draining");
  p_examine_running :
  assert property (examine |-> dp_rst_n)
  else $error("entry examined while the datapath is held");
  p_range_room :
  assert property (range_count_q + 3'(range_push_a) + 3'(range_push_b) <= 3'd4)
  else $error("frame-ended range queue overflow");

  // CONTEXTS AND ARMING
  p_arm_free_context :
  assert property (arm_now |-> !held_q[free_ctx])
  else $error("allocated a held context");
  p_arm_lead :
  assert property (plan_all_arm_valid |-> $signed(
      plan_all_arm.open_tick - plan_all_tick
  ) >= $signed(
      TICK_W'(ARM_MIN_LEAD_TICKS - 2)
  ))
  else $error("aperture opens too soon after its arm");
  p_sched_after_examine :
  assert property (plan_report_sched_valid && plan_report_sched.has_ctx |->
                   plan_report_sched.status == STATUS_DETECTED)
  else $error("armed entry scheduled with a reject status");

endmodule

bind jh_plan jh_plan_checker #(.NUM_CONTEXTS(NUM_CONTEXTS)) u_plan_checker (.*);
