// Assertions on the plan unit: window latency, walk bounds, context ownership and arming lead.
module jh_plan_checker
  import jh_pkg::*;
#(
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int ARM_MIN_LEAD_TICKS = ARM_MIN_LEAD,
    parameter int NUM_SLOTS = RECORD_SLOTS,
    localparam int SLOT_COUNT_W = $clog2(NUM_SLOTS + 1)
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
    input logic [NUM_CONTEXTS-1:0] drained_q,
    input logic                    release_any,
    input logic [       CTX_W-1:0] release_pick,
    input logic                    plan_all_release_valid,
    input logic [       CTX_W-1:0] plan_all_release_ctx,
    input logic [SLOT_COUNT_W-1:0] slots_used_q,
    input logic                    report_plan_slot_valid,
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
      TICK_W'(ARM_MIN_LEAD_TICKS - 4)
  ))
  else $error("aperture opens too soon after its arm");
  p_arm_after_release :
  assert property (plan_all_release_valid |-> !plan_all_arm_valid ||
                   (plan_all_arm.ctx != plan_all_release_ctx))
  else $error("context armed in the cycle of its release");

  // RELEASE AT THE DRAIN TIME
  // A drained context waits only for lower-numbered drained contexts, so at most one cycle
  // per context.
  logic [NUM_CONTEXTS-1:0][CTX_W:0] drained_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_wait_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (held_q[c] && drained_q[c]) begin
          drained_wait_q[c] <= drained_wait_q[c] + 1'b1;
        end else begin
          drained_wait_q[c] <= '0;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_drain_wait
    p_release_bound :
    assert property (drained_wait_q[c] <= (CTX_W + 1)'($unsigned(NUM_CONTEXTS)))
    else $error("drained context %0d not released", c);
  end

  p_release_lowest :
  assert property (release_any |-> ((held_q & drained_q) & ((NUM_CONTEXTS'(1'b1) << release_pick) -
                                                             NUM_CONTEXTS'(1'b1))) == '0)
  else $error("a lower-numbered drained context was passed over");
  p_release_next :
  assert property (release_any |=> plan_all_release_valid && plan_all_release_ctx == $past(
      release_pick
  ))
  else $error("release not broadcast in the cycle after it was chosen");
  p_release_drained :
  assert property (plan_all_release_valid |-> !held_q[plan_all_release_ctx])
  else $error("released context still held");

  // RECORD SLOTS
  p_slot_bound :
  assert property (slots_used_q <= SLOT_COUNT_W'($unsigned(NUM_SLOTS)))
  else $error("more record slots in use than the store holds");
  p_slot_return :
  assert property (report_plan_slot_valid |-> slots_used_q != '0)
  else $error("record slot returned that was never taken");

  p_sched_after_examine :
  assert property (plan_report_sched_valid && plan_report_sched.has_ctx |->
                   plan_report_sched.status == STATUS_DETECTED)
  else $error("armed entry scheduled with a reject status");

endmodule

bind jh_plan jh_plan_checker #(
    .NUM_CONTEXTS      (NUM_CONTEXTS),
    .ARM_MIN_LEAD_TICKS(ARM_MIN_LEAD_TICKS),
    .NUM_SLOTS         (NUM_SLOTS)
) u_plan_checker (
    .win1_valid_q (u_store.win1_valid_q),
    .win1_read_q  (u_store.win1_read_q),
    .win1_write_q (u_store.win1_write_q),
    .win1_commit_q(u_store.win1_commit_q),
    .engine_owns  (u_store.engine_owns),
    .*
);
