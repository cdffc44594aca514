// Tick timebase, frame strobe, double-buffered time plan, the walk and the arm queues.
module jh_plan
  import jh_pkg::*;
  import jh_plan_pkg::*;
#(
    parameter int NUM_ENTRIES = PLAN_ENTRIES,
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int FRAME_LEAD_TICKS = FRAME_LEAD,
    parameter logic [3:0][ARM_LEAD_W-1:0] ARM_LEAD_TICKS = ARM_LEAD_RATE,  // A(r), A(0) the largest
    parameter int QUEUE_DEPTH = ARM_QUEUE,
    parameter int REJECT_WORDS = 8 * ARM_QUEUE,
    parameter int REPORT_LATENCY_CYCLES = REPORT_LATENCY,
    parameter int ARM_MIN_LEAD_TICKS = ARM_MIN_LEAD,
    parameter int RESTART_WAIT_CYCLES = RESTART_CYCLES,
    parameter int DURATION_SHIFT = 0,  // shortens bursts for proofs at small sizes
    parameter int DRAIN_SHIFT = 0,  // shortens drain times for proofs at small sizes
    parameter int NUM_SLOTS = RECORD_SLOTS,
    parameter logic [TICK_W-1:0] TICK_RESET = '0
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,    // also sampled by the bound checker to disable its properties
    // verilator lint_on SYNCASYNCNET
    input logic dp_hold,  // DATAPATH_RESET set or the datapath still in reset

    input logic               frame_plan_strobe,
    input jh_cfg_plan_t       host_plan_cfg,
    input logic         [7:0] host_plan_search,   // SOB_SEARCH, max-search steps

    // PLAN WINDOW
    input  logic             host_plan_win_valid,
    input  jh_plan_win_req_t host_plan_win_req,
    output logic             plan_host_win_valid,
    output jh_plan_win_rsp_t plan_host_win_rsp,
    output jh_plan_status_t  plan_host_status,

    // TIMEBASE AND CONTEXT COMMANDS
    output logic    [TICK_W-1:0] plan_all_tick,
    output logic                 plan_all_arm_valid,
    output jh_arm_t              plan_all_arm,
    output logic                 plan_all_release_valid,
    output logic    [ CTX_W-1:0] plan_all_release_ctx,

    // SCHEDULE TO REPORT
    output logic      plan_report_sched_valid,
    output jh_sched_t plan_report_sched,
    input  logic      report_plan_slot_valid    // a record slot returned
);

  localparam int ADDR_W = $clog2(NUM_ENTRIES);
  localparam int IDX_W = PLAN_COUNT_W;
  localparam logic [TICK_W-1:0] TICK_STEP = TICK_W'($unsigned(TICKS_PER_CYCLE));
  localparam logic [GUARD_W:0] ARM_LEAD_G = (GUARD_W + 1)'(ARM_LEAD_TICKS[0]);
  localparam logic [GUARD_W:0] ARM_MIN_G = (GUARD_W + 1)'($unsigned(ARM_MIN_LEAD_TICKS));

  // A record must reach the report a few cycles before its due cycle.
  if (REPORT_LATENCY_CYCLES < 8) begin : g_latency_check
    $error("REPORT_LATENCY_CYCLES below 8 leaves the report too little time");
  end

  // TIMEBASE
  // The tick broadcast to the other units comes from a copy of the timebase register, so the
  // plan's own tick compares do not share a net with every reader of the tick in the block.
  logic [TICK_W-1:0] tick_q;
  logic [TICK_W-1:0] tick_next;
  (* keep *) logic [TICK_W-1:0] tick_all_q;

  assign tick_next = tick_q + TICK_STEP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= TICK_RESET;
      tick_all_q <= TICK_RESET;
    end else begin
      tick_q <= tick_next;
      tick_all_q <= tick_next;
    end
  end

  assign plan_all_tick = tick_all_q;

  // FRAME STROBE
  logic                   strobe_seen_q;
  logic [     TICK_W-1:0] strobe_host_time_q;
  logic                   strobe_early_q;
  logic [FRAME_NUM_W-1:0] frame_q;
  logic                   strobe_accept;
  logic                   strobe_early;

  // Whether a strobe would be accepted is worked out a cycle ahead. The ticks from the
  // last accepted strobe to the next cycle are counted in a register of their own, so the
  // compare starts at a flop rather than behind a three-operand sum.
  logic                   strobe_gap_ok_q;
  logic [     TICK_W-1:0] strobe_gap_q;

  assign strobe_accept = frame_plan_strobe && (!strobe_seen_q || strobe_gap_ok_q);
  assign strobe_early  = frame_plan_strobe && !strobe_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_gap_q <= TICK_RESET + TICK_STEP;
    end else if (strobe_accept) begin
      strobe_gap_q <= TICK_STEP + TICK_STEP;
    end else begin
      strobe_gap_q <= strobe_gap_q + TICK_STEP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_gap_ok_q <= 1'b0;
    end else if (strobe_accept) begin
      strobe_gap_ok_q <= TICKS_PER_CYCLE >= FRAME_LEAD_TICKS;
    end else begin
      strobe_gap_ok_q <= $signed(strobe_gap_q) >= $signed(TICK_W'(FRAME_LEAD_TICKS));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_seen_q <= 1'b0;
      strobe_host_time_q <= '0;
      strobe_early_q <= 1'b0;
      frame_q <= '0;
    end else begin
      if (strobe_accept) begin
        strobe_seen_q <= 1'b1;
        strobe_host_time_q <= tick_q + host_plan_cfg.time_offset;
        frame_q <= frame_q + 1'b1;
      end
      if (strobe_early) begin
        strobe_early_q <= 1'b1;
      end
    end
  end

  // GUARD
  logic [  GUARD_W-1:0] guard_q;
  logic [GUARD_W+1-1:0] guard_lead_q;  // G + A
  logic [GUARD_W+1-1:0] guard_min_q;  // G + ARM_MIN_LEAD

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
      guard_lead_q <= '0;
      guard_min_q <= '0;
    end else begin
      guard_q <= host_plan_cfg.guard;
      guard_lead_q <= {1'b0, host_plan_cfg.guard} + ARM_LEAD_G;
      guard_min_q <= {1'b0, host_plan_cfg.guard} + ARM_MIN_G;
    end
  end

  // BANK STATE
  logic [1:0] bank_valid_q;
  logic [1:0][IDX_W-1:0] bank_count_q;
  logic active_q;
  logic pending_q;

  // PLAN STORE
  logic host_bank;
  logic win_protect;
  logic commit_accept;
  logic [IDX_W-1:0] commit_count;
  walk_entry_t [1:0] bank_entry;
  walk_entry_t [1:0] first_entry;
  logic [1:0] first_ready;
  logic [ADDR_W-1:0] engine_addr;
  logic cur_valid_q;
  logic cur_bank_q;
  logic nxt_valid_q;

  // The host always reaches the bank the walk does not own, so the walk's reads never wait.
  assign host_bank   = cur_valid_q ? !cur_bank_q : !active_q;
  assign win_protect = pending_q || (cur_valid_q && (cur_bank_q != active_q));

  jh_plan_store #(
      .NUM_ENTRIES   (NUM_ENTRIES),
      .DURATION_SHIFT(DURATION_SHIFT)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_plan_win_valid(host_plan_win_valid),
      .host_plan_win_req  (host_plan_win_req),
      .plan_host_win_valid(plan_host_win_valid),
      .plan_host_win_rsp  (plan_host_win_rsp),
      .win_protect        (win_protect),
      .host_bank          (host_bank),
      .engine_valid       (cur_valid_q),
      .engine_bank        (cur_bank_q),
      .engine_addr        (engine_addr),
      .commit_accept      (commit_accept),
      .commit_count       (commit_count),
      .bank_entry         (bank_entry),
      .first_entry        (first_entry),
      .first_ready        (first_ready)
  );

  // WALK
  logic no_slot;
  logic [3:0] queue_full;
  logic queue_now;
  jh_rate_e queue_rate;
  logic exam_valid_q;
  logic exam_queued_q;
  jh_status_e exam_status_q;
  logic [TICK_W-1:0] exam_reject_due_q;
  logic [FRAME_NUM_W-1:0] exam_frame_q;
  logic [PLAN_IDX_W-1:0] exam_index_q;
  walk_entry_t exam_entry_q;
  logic [TICK_W-1:0] exam_open_tick_q;
  logic [TICK_W-1:0] exam_arm_tick_q;
  logic [GUARD_W-1:0] exam_guard_q;
  logic range_pop;
  logic range_valid;
  plan_range_t range_head;

  jh_plan_walk #(
      .NUM_ENTRIES          (NUM_ENTRIES),
      .FRAME_LEAD_TICKS     (FRAME_LEAD_TICKS),
      .ARM_LEAD_MAX_TICKS   (int'(ARM_LEAD_TICKS[0])),
      .ARM_LEAD_TICKS       (ARM_LEAD_TICKS),
      .REPORT_LATENCY_CYCLES(REPORT_LATENCY_CYCLES),
      .TICK_RESET           (TICK_RESET)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_hold          (dp_hold),
      .tick_q           (tick_q),
      .strobe_accept    (strobe_accept),
      .frame_q          (frame_q),
      .guard_q          (guard_q),
      .guard_lead_q     (guard_lead_q),
      .guard_min_q      (guard_min_q),
      .active_q         (active_q),
      .pending_q        (pending_q),
      .bank_valid_q     (bank_valid_q),
      .bank_count_q     (bank_count_q),
      .bank_entry       (bank_entry),
      .first_entry      (first_entry),
      .first_ready      (first_ready),
      .cur_valid_q      (cur_valid_q),
      .cur_bank_q       (cur_bank_q),
      .nxt_valid_q      (nxt_valid_q),
      .engine_addr      (engine_addr),
      .queue_full       (queue_full),
      .no_slot          (no_slot),
      .queue_now        (queue_now),
      .queue_rate       (queue_rate),
      .exam_valid_q     (exam_valid_q),
      .exam_queued_q    (exam_queued_q),
      .exam_status_q    (exam_status_q),
      .exam_reject_due_q(exam_reject_due_q),
      .exam_frame_q     (exam_frame_q),
      .exam_index_q     (exam_index_q),
      .exam_entry_q     (exam_entry_q),
      .exam_open_tick_q (exam_open_tick_q),
      .exam_arm_tick_q  (exam_arm_tick_q),
      .exam_guard_q     (exam_guard_q),
      .range_pop        (range_pop),
      .range_valid      (range_valid),
      .range_head       (range_head)
  );

  // ARM QUEUES, ARM STAGE AND SCHEDULE
  logic [CTX_W-1:0] free_ctx;
  logic [NUM_CONTEXTS-1:0] held_q;
  logic [NUM_CONTEXTS-1:0] held_now;
  logic arm_now;
  logic arm_reject;
  logic take1_ctx_q;
  logic [CTX_W-1:0] take1_ctx_id_q;
  logic arm_valid_q;
  jh_arm_t arm_q;

  jh_plan_arm #(
      .NUM_CONTEXTS         (NUM_CONTEXTS),
      .ARM_LEAD_TICKS       (ARM_LEAD_TICKS),
      .QUEUE_DEPTH          (QUEUE_DEPTH),
      .REJECT_WORDS         (REJECT_WORDS),
      .REPORT_LATENCY_CYCLES(REPORT_LATENCY_CYCLES),
      .ARM_MIN_LEAD_TICKS   (ARM_MIN_LEAD_TICKS),
      .RESTART_WAIT_CYCLES  (RESTART_WAIT_CYCLES),
      .TICK_RESET           (TICK_RESET)
  ) u_arm (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dp_hold                (dp_hold),
      .tick_q                 (tick_q),
      .queue_now              (queue_now),
      .queue_rate             (queue_rate),
      .queue_full             (queue_full),
      .exam_valid_q           (exam_valid_q),
      .exam_queued_q          (exam_queued_q),
      .exam_status_q          (exam_status_q),
      .exam_reject_due_q      (exam_reject_due_q),
      .exam_frame_q           (exam_frame_q),
      .exam_index_q           (exam_index_q),
      .exam_entry_q           (exam_entry_q),
      .exam_open_tick_q       (exam_open_tick_q),
      .exam_arm_tick_q        (exam_arm_tick_q),
      .exam_guard_q           (exam_guard_q),
      .held_q                 (held_q),
      .free_ctx               (free_ctx),
      .arm_now                (arm_now),
      .arm_reject             (arm_reject),
      .take1_ctx_q            (take1_ctx_q),
      .take1_ctx_id_q         (take1_ctx_id_q),
      .range_valid            (range_valid),
      .range_head             (range_head),
      .range_pop              (range_pop),
      .arm_valid_q            (arm_valid_q),
      .arm_q                  (arm_q),
      .plan_report_sched_valid(plan_report_sched_valid),
      .plan_report_sched      (plan_report_sched)
  );

  assign plan_all_arm_valid = arm_valid_q;
  assign plan_all_arm = arm_q;

  // CONTEXT RELEASE AND RECORD SLOTS
  jh_plan_release #(
      .NUM_CONTEXTS         (NUM_CONTEXTS),
      .REPORT_LATENCY_CYCLES(REPORT_LATENCY_CYCLES),
      .DRAIN_SHIFT          (DRAIN_SHIFT),
      .NUM_SLOTS            (NUM_SLOTS)
  ) u_release (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tick_q                (tick_q),
      .host_plan_search      (host_plan_search),
      .queue_now             (queue_now),
      .arm_now               (arm_now),
      .arm_reject            (arm_reject),
      .free_ctx              (free_ctx),
      .held_q                (held_q),
      .held_now              (held_now),
      .no_slot               (no_slot),
      .take1_ctx_q           (take1_ctx_q),
      .take1_ctx_id_q        (take1_ctx_id_q),
      .arm_valid_q           (arm_valid_q),
      .arm_q                 (arm_q),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .report_plan_slot_valid(report_plan_slot_valid)
  );

  // BANK CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_q <= '0;
      bank_count_q <= '0;
      active_q <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (strobe_accept && pending_q) begin
        active_q  <= !active_q;
        pending_q <= 1'b0;
      end else if (commit_accept) begin
        pending_q <= 1'b1;
        bank_valid_q[!active_q] <= 1'b1;
        bank_count_q[!active_q] <= commit_count;
      end
    end
  end

  // HOST STATUS
  always_comb begin
    plan_host_status = '0;
    plan_host_status.bank_valid = bank_valid_q;
    plan_host_status.active_bank = active_q;
    plan_host_status.commit_pending = pending_q;
    plan_host_status.draining = nxt_valid_q;
    plan_host_status.strobe_early = strobe_early_q;
    plan_host_status.frame = frame_q;
    plan_host_status.time_now = tick_q + host_plan_cfg.time_offset;
    plan_host_status.strobe_time = strobe_host_time_q;
    plan_host_status.ctx_busy[NUM_CONTEXTS-1:0] = held_now;
  end

endmodule
