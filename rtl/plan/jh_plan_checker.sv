// Assertions on the plan unit: window latency, arming lead and the record schedule.
module jh_plan_checker
  import jh_pkg::*;
#(
    parameter int ARM_MIN_LEAD_TICKS = ARM_MIN_LEAD
) (
    // verilator lint_off UNUSEDSIGNAL
    // A checker reads only the fields that its properties name.
    input logic clk,
    input logic rst_n,

    input logic host_plan_win_valid,
    input logic plan_host_win_valid,
    input logic win1_valid_q,
    input logic win1_read_q,
    input logic win1_write_q,
    input logic win1_commit_q,
    input logic host_bank,
    input logic [1:0] engine_owns,

    input logic                   plan_all_arm_valid,
    input jh_arm_t                plan_all_arm,
    input logic      [TICK_W-1:0] plan_all_tick,
    input logic                   plan_all_release_valid,
    input logic      [ CTX_W-1:0] plan_all_release_ctx,
    input logic                   plan_report_sched_valid,
    input jh_sched_t              plan_report_sched
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int ARM_LEAD_AFTER = ARM_MIN_LEAD_TICKS / 2 - 4;  // open after the arm command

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

  // ARMING
  p_arm_lead :
  assert property (plan_all_arm_valid |-> $signed(
      plan_all_arm.open_tick - plan_all_tick
  ) >= $signed(
      TICK_W'(ARM_LEAD_AFTER)
  ))
  else $error("aperture opens too soon after its arm");
  p_arm_after_release :
  assert property (plan_all_release_valid |-> !plan_all_arm_valid ||
                   (plan_all_arm.ctx != plan_all_release_ctx))
  else $error("context armed in the cycle of its release");

  p_sched_after_examine :
  assert property (plan_report_sched_valid && plan_report_sched.has_ctx |->
                   plan_report_sched.status == STATUS_DETECTED)
  else $error("armed entry scheduled with a reject status");

endmodule

bind jh_plan jh_plan_checker #(
    .ARM_MIN_LEAD_TICKS(ARM_MIN_LEAD_TICKS)
) u_plan_checker (
    .win1_valid_q (u_store.win1_valid_q),
    .win1_read_q  (u_store.win1_read_q),
    .win1_write_q (u_store.win1_write_q),
    .win1_commit_q(u_store.win1_commit_q),
    .engine_owns  (u_store.engine_owns),
    .*
);
