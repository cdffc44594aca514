// Arm command and record schedule of an examined entry.
module jh_plan_arm
  import jh_pkg::*;
  import jh_plan_pkg::*;
#(
    parameter int REPORT_LATENCY_CYCLES = REPORT_LATENCY
) (
    input logic clk,
    input logic rst_n,

    // EXAMINED ENTRY
    input logic                          exam_valid_q,
    input logic                          exam_has_ctx_q,
    input jh_status_e                    exam_status_q,
    input logic        [     TICK_W-1:0] exam_reject_due_q,
    input logic        [      CTX_W-1:0] exam_ctx_q,
    input logic        [FRAME_NUM_W-1:0] exam_frame_q,
    input logic        [ PLAN_IDX_W-1:0] exam_index_q,
    input walk_entry_t                   exam_entry_q,
    input logic        [     TICK_W-1:0] exam_start_q,
    input logic        [     TICK_W-1:0] exam_open_base_q,
    input logic        [     TICK_W-1:0] exam_close_base_q,
    input logic        [    GUARD_W-1:0] exam_guard_q,

    // FRAME-ENDED RANGES
    input  logic        range_valid,
    input  plan_range_t range_head,
    output logic        range_pop,

    output logic      arm_valid_q,
    output jh_arm_t   arm_q,
    output logic      plan_report_sched_valid,
    output jh_sched_t plan_report_sched
);

  localparam logic [TICK_W-1:0] DUE_LEAD = TICK_W'($unsigned(
      TICKS_PER_CYCLE * REPORT_LATENCY_CYCLES
  ));

  // ARM STAGE
  // The aperture ticks take a stage of their own after the bank read.
  logic sched_entry_valid_q;
  logic sched_has_ctx_q;
  jh_status_e sched_status_q;
  logic [TICK_W-1:0] sched_reject_due_q;
  logic [TICK_W-1:0] exam_sched_tick;

  assign exam_sched_tick = exam_start_q + TICK_W'(exam_entry_q.tick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_q <= 1'b0;
      sched_entry_valid_q <= 1'b0;
      sched_has_ctx_q <= 1'b0;
      sched_status_q <= STATUS_DETECTED;
      sched_reject_due_q <= '0;
    end else begin
      arm_valid_q <= exam_valid_q && exam_has_ctx_q;
      sched_entry_valid_q <= exam_valid_q;
      if (exam_valid_q) begin
        sched_has_ctx_q <= exam_has_ctx_q;
        sched_status_q <= exam_status_q;
        sched_reject_due_q <= exam_reject_due_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (exam_valid_q) begin
      arm_q.ctx <= exam_ctx_q;
      arm_q.frame <= exam_frame_q;
      arm_q.index <= exam_index_q;
      arm_q.entry.tick <= exam_entry_q.tick;
      arm_q.entry.offset <= exam_entry_q.offset;
      arm_q.entry.bin <= exam_entry_q.fields.bin;
      arm_q.entry.rate <= exam_entry_q.fields.rate;
      arm_q.entry.modulation <= exam_entry_q.fields.modulation;
      arm_q.entry.length <= exam_entry_q.fields.length;
      arm_q.sched_tick <= exam_sched_tick;
      arm_q.open_tick <= exam_open_base_q + TICK_W'(exam_entry_q.tick);
      arm_q.close_tick <= exam_close_base_q + TICK_W'(exam_entry_q.tick) +
          TICK_W'(exam_entry_q.fields.duration);
      arm_q.guard <= exam_guard_q;
    end
  end

  // SCHEDULE
  logic sched_valid_q;
  jh_sched_t sched_q;

  assign range_pop = !sched_entry_valid_q && range_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_valid_q <= 1'b0;
    end else begin
      sched_valid_q <= sched_entry_valid_q || range_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_entry_valid_q) begin
      sched_q.frame <= arm_q.frame;
      sched_q.index <= arm_q.index;
      sched_q.last_index <= arm_q.index;
      sched_q.has_ctx <= sched_has_ctx_q;
      sched_q.ctx <= arm_q.ctx;
      sched_q.status <= sched_status_q;
      sched_q.due_tick <= sched_has_ctx_q ? arm_q.close_tick + DUE_LEAD : sched_reject_due_q;
    end else if (range_pop) begin
      sched_q.frame <= range_head.frame;
      sched_q.index <= range_head.first;
      sched_q.last_index <= range_head.last;
      sched_q.has_ctx <= 1'b0;
      sched_q.ctx <= '0;
      sched_q.status <= STATUS_FRAME_ENDED;
      sched_q.due_tick <= range_head.due_tick;
    end
  end

  assign plan_report_sched_valid = sched_valid_q;
  assign plan_report_sched = sched_q;

endmodule
