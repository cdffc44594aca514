// Tick timebase, frame strobe, double-buffered time plan and the arming walk.
module jh_plan
  import jh_pkg::*;
  import jh_plan_pkg::*;
#(
    parameter int NUM_ENTRIES = PLAN_ENTRIES,
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int FRAME_LEAD_TICKS = FRAME_LEAD,
    parameter int ARM_LEAD_TICKS = ARM_LEAD,
    parameter int REPORT_LATENCY_CYCLES = REPORT_LATENCY,
    parameter int ARM_MIN_LEAD_TICKS = ARM_MIN_LEAD,
    parameter int DURATION_SHIFT = 0,  // shortens bursts for proofs at small sizes
    parameter int DRAIN_SHIFT = 0,  // shortens drain times for proofs at small sizes
    parameter int NUM_SLOTS = RECORD_SLOTS,
    parameter logic [TICK_W-1:0] TICK_RESET = '0
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,    // also sampled by the bound checker to disable its properties
    // verilator lint_on SYNCASYNCNET
    input logic dp_rst_n,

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
  localparam int REL_W = 36;  // tick relative to a frame start, signed
  localparam int RANGE_DEPTH = 4;
  localparam int RANGE_PTR_W = 2;
  localparam logic [TICK_W-1:0] TICK_STEP = TICK_W'($unsigned(TICKS_PER_CYCLE));
  localparam logic [TICK_W-1:0] DUE_LEAD = TICK_W'($unsigned(
      TICKS_PER_CYCLE * REPORT_LATENCY_CYCLES
  ));
  localparam logic [TICK_W-1:0] FRAME_LEAD_T = TICK_W'($unsigned(FRAME_LEAD_TICKS));
  localparam logic [TICK_W-1:0] REJECT_LEAD = TICK_W'($unsigned(ARM_LEAD_TICKS)) + DUE_LEAD;
  localparam logic signed [REL_W-1:0] REL_START = REL_W'(TICKS_PER_CYCLE - FRAME_LEAD_TICKS);
  localparam logic signed [REL_W-1:0] REL_STEP = REL_W'(TICKS_PER_CYCLE);
  localparam logic signed [REL_W-1:0] REL_MAX = {2'b01, {(REL_W - 2) {1'b0}}};
  localparam logic [GUARD_W:0] ARM_LEAD_G = (GUARD_W + 1)'($unsigned(ARM_LEAD_TICKS));
  localparam logic [GUARD_W:0] ARM_MIN_G = (GUARD_W + 1)'($unsigned(ARM_MIN_LEAD_TICKS));
  localparam logic [LEN_W-1:0] LEN_LOW = LEN_W'($unsigned(LEN_MIN));
  localparam logic [LEN_W-1:0] LEN_HIGH = LEN_W'($unsigned(LEN_MAX));
  localparam int DRAIN_TICK_W = 15;
  localparam int DRAIN_EXTRA_W = 16;
  // Drain ticks are compared by their modular difference on the low bits. Any 21-bit duration
  // keeps a drain tick within 2^22 ticks of the timebase, which makes the comparison exact.
  localparam int DRAIN_CMP_W = 23;
  localparam int SLOT_COUNT_W = $clog2(NUM_SLOTS + 1);
  localparam logic [SLOT_COUNT_W-1:0] SLOTS_ALL = SLOT_COUNT_W'($unsigned(NUM_SLOTS));
  localparam logic [DRAIN_CMP_W-1:0] DRAIN_LOOK = DRAIN_CMP_W'(2 * TICKS_PER_CYCLE);
  localparam int DRAIN_MAX = (int'(DRAIN_BASE[3]) + DRAIN_STEP * 255 - int'($signed(
      DRAIN_CREDIT[3]
  ))) >> DRAIN_SHIFT;

  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] first;
    logic [PLAN_IDX_W-1:0] last;
    logic [TICK_W-1:0] due_tick;
  } range_t;

  // A record must reach the report a few cycles before its due cycle.
  if (REPORT_LATENCY_CYCLES < 8) begin : g_latency_check
    $error("REPORT_LATENCY_CYCLES below 8 leaves the report too little time");
  end

  // The longest drain, the release queue and the copy into the record store must fit in L.
  if (2 * REPORT_LATENCY_CYCLES < DRAIN_MAX + 2 * (NUM_CONTEXTS + 5)) begin : g_drain_check
    $error("the longest drain time does not fit in REPORT_LATENCY_CYCLES");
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
  assign strobe_early = frame_plan_strobe && !strobe_accept;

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

  // WALK STATE
  logic cur_valid_q;
  logic cur_bank_q;
  logic [FRAME_NUM_W-1:0] cur_frame_q;
  logic [TICK_W-1:0] cur_start_q;  // frame start F
  logic signed [REL_W-1:0] cur_rel_q;  // timebase minus F
  logic [IDX_W-1:0] cur_count_q;
  logic [IDX_W-1:0] cur_idx_q;
  logic cur_blocked_q;

  logic nxt_valid_q;
  logic nxt_bank_q;
  logic [FRAME_NUM_W-1:0] nxt_frame_q;
  logic [TICK_W-1:0] nxt_start_q;
  logic signed [REL_W-1:0] nxt_rel_q;
  logic [IDX_W-1:0] nxt_count_q;
  logic nxt_blocked_q;
  logic signed [REL_W-1:0] nxt_delta_q;  // F of the next walk minus F of this one

  // The walk's limits are kept as sums in their own registers, a cycle behind GUARD.
  logic signed [REL_W-1:0] rel_open_lead_q;  // cur_rel_q + G + A
  logic signed [REL_W-1:0] rel_open_min_q;  // cur_rel_q + G + ARM_MIN_LEAD
  logic signed [REL_W-1:0] next_open_limit_q;  // nxt_delta_q + G

  // PLAN STORE
  logic host_bank;
  logic win_protect;
  logic commit_accept;
  logic [IDX_W-1:0] commit_count;
  walk_entry_t [1:0] bank_entry;
  walk_entry_t [1:0] first_entry;
  logic [1:0] first_ready;
  logic [ADDR_W-1:0] engine_addr;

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

  // HEAD OF THE WALK
  walk_entry_t head;
  logic head_valid;
  logic head_first;

  assign head_first = (cur_idx_q == '0);
  assign head = head_first ? first_entry[cur_bank_q] : bank_entry[cur_bank_q];
  assign head_valid = !head_first || first_ready[cur_bank_q];

  // EXAMINATION
  logic signed [REL_W-1:0] head_tick;
  logic signed [REL_W-1:0] rel_open_lead;  // timebase minus (open - A), relative to T
  logic signed [REL_W-1:0] rel_open_min;
  logic signed [REL_W-1:0] next_open_limit;
  logic exhausted;
  logic head_ok;
  logic due_now;
  logic late;
  logic invalid;
  logic opens_past;
  logic drain_stop;
  logic examine;
  logic no_context;
  logic arm_now;
  logic [NUM_CONTEXTS-1:0] held_q;
  logic no_slot;
  logic [CTX_W-1:0] free_ctx;
  logic [IDX_W-1:0] idx_next;

  assign head_tick = $signed(REL_W'(head.tick));
  assign rel_open_lead = rel_open_lead_q;
  assign rel_open_min = rel_open_min_q;
  assign next_open_limit = next_open_limit_q;

  assign exhausted = cur_idx_q >= cur_count_q;
  assign head_ok = cur_valid_q && !exhausted && head_valid;
  assign due_now = rel_open_lead >= head_tick;
  assign late = rel_open_min > head_tick;
  assign invalid = (head.fields.modulation != MOD_QPSK) ||
      (head.fields.length < LEN_LOW) || (head.fields.length > LEN_HIGH) ||
      (head.tick < PLAN_TICK_W'(guard_q));
  assign opens_past = nxt_valid_q && (head_tick >= next_open_limit);
  assign drain_stop = cur_valid_q && nxt_valid_q &&
      (exhausted || cur_blocked_q || !dp_rst_n || (head_ok && opens_past));
  assign examine = head_ok && !cur_blocked_q && dp_rst_n && due_now && !opens_past;
  assign no_context = (&held_q) || no_slot;
  assign arm_now = examine && !invalid && !late && !no_context;
  assign idx_next = cur_idx_q + IDX_W'(examine);

  // Engine reads the entry after the head, so it is ready when the head is examined.
  assign engine_addr = (idx_next == '0) ? ADDR_W'(1) : ADDR_W'(idx_next);

  always_comb begin
    free_ctx = '0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (!held_q[c]) begin
        free_ctx = CTX_W'($unsigned(c));
      end
    end
  end

  // EXAMINED ENTRY
  logic exam_valid_q;
  logic exam_has_ctx_q;
  jh_status_e exam_status_q;
  logic [TICK_W-1:0] exam_reject_due_q;
  logic [CTX_W-1:0] exam_ctx_q;
  logic [FRAME_NUM_W-1:0] exam_frame_q;
  logic [PLAN_IDX_W-1:0] exam_index_q;
  walk_entry_t exam_entry_q;
  logic [TICK_W-1:0] exam_start_q;
  logic [TICK_W-1:0] exam_open_base_q;  // F - G
  logic [TICK_W-1:0] exam_close_base_q;  // F + G
  logic [GUARD_W-1:0] exam_guard_q;
  jh_status_e exam_status;

  always_comb begin
    if (invalid) begin
      exam_status = STATUS_INVALID;
    end else if (late) begin
      exam_status = STATUS_LATE;
    end else if (no_context) begin
      exam_status = STATUS_NO_CONTEXT;
    end else begin
      exam_status = STATUS_DETECTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exam_valid_q <= 1'b0;
      exam_has_ctx_q <= 1'b0;
      exam_status_q <= STATUS_DETECTED;
      exam_reject_due_q <= '0;
      exam_ctx_q <= '0;
    end else begin
      exam_valid_q <= examine;
      if (examine) begin
        exam_has_ctx_q <= arm_now;
        exam_status_q <= exam_status;
        exam_reject_due_q <= tick_q + REJECT_LEAD;
        exam_ctx_q <= arm_now ? free_ctx : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (examine) begin
      exam_frame_q <= cur_frame_q;
      exam_index_q <= PLAN_IDX_W'(cur_idx_q);
      exam_entry_q <= head;
      exam_start_q <= cur_start_q;
      exam_open_base_q <= cur_start_q - TICK_W'(guard_q);
      exam_close_base_q <= cur_start_q + TICK_W'(guard_q);
      exam_guard_q <= guard_q;
    end
  end

  // ARM STAGE
  // The aperture ticks take a stage of their own after the bank read.
  logic arm_valid_q;
  jh_arm_t arm_q;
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

  assign plan_all_arm_valid = arm_valid_q;
  assign plan_all_arm = arm_q;

  // DRAIN TIME PER RATE
  logic [7:0] search_q;
  logic [3:0][DRAIN_EXTRA_W-1:0] drain_extra_q;  // signed steps term less the credit
  logic [3:0][DRAIN_TICK_W-1:0] drain_ticks_q;
  logic [DRAIN_EXTRA_W-1:0] drain_steps;  // 21 x search steps

  assign drain_steps = (DRAIN_EXTRA_W'(search_q) << 4) + (DRAIN_EXTRA_W'(search_q) << 2) +
      DRAIN_EXTRA_W'(search_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_q <= '0;
      drain_extra_q <= '0;
      drain_ticks_q <= '0;
    end else begin
      search_q <= host_plan_search;
      for (int r = 0; r < 4; r++) begin
        drain_extra_q[r] <= drain_steps - {DRAIN_CREDIT[r][DRAIN_W], DRAIN_CREDIT[r]};
        drain_ticks_q[r] <= (DRAIN_TICK_W'(DRAIN_BASE[r]) +
            (drain_extra_q[r][DRAIN_EXTRA_W-1] ? '0 : DRAIN_TICK_W'(drain_extra_q[r]))) >>
            DRAIN_SHIFT;
      end
    end
  end

  // CONTEXTS HELD AND THEIR RELEASE
  // Every context compares its own drain tick with the timebase, and the lowest-numbered
  // drained context is released, so contexts that drain together leave one per cycle.
  logic [NUM_CONTEXTS-1:0][DRAIN_CMP_W-1:0] drain_tick_q;
  logic [NUM_CONTEXTS-1:0] drained_q;
  logic [NUM_CONTEXTS-1:0] release_ready;
  logic release_any;
  logic [CTX_W-1:0] release_pick;
  logic release_valid_q;
  logic [CTX_W-1:0] release_ctx_q;
  logic [DRAIN_CMP_W-1:0] drain_look;
  logic [NUM_CONTEXTS-1:0] drain_stale;

  assign release_ready = drained_q & held_q;

  // A context on its way from examination to arm still has its old drain tick.
  always_comb begin
    drain_stale = '0;
    if (arm_now) begin
      drain_stale[free_ctx] = 1'b1;
    end
    if (exam_valid_q && exam_has_ctx_q) begin
      drain_stale[exam_ctx_q] = 1'b1;
    end
    if (arm_valid_q) begin
      drain_stale[arm_q.ctx] = 1'b1;
    end
  end
  assign drain_look = tick_q[DRAIN_CMP_W-1:0] + DRAIN_LOOK;

  always_comb begin
    release_any  = |release_ready;
    release_pick = '0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (release_ready[c]) begin
        release_pick = CTX_W'($unsigned(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arm_valid_q) begin
      drain_tick_q[arm_q.ctx] <= arm_q.close_tick[DRAIN_CMP_W-1:0] +
          DRAIN_CMP_W'(drain_ticks_q[arm_q.entry.rate]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= '0;
      release_valid_q <= 1'b0;
      release_ctx_q <= '0;
      held_q <= '0;
    end else begin
      release_valid_q <= release_any;
      if (release_any) begin
        release_ctx_q <= release_pick;
      end
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        logic [DRAIN_CMP_W-1:0] drain_diff;
        drain_diff = drain_look - drain_tick_q[c];
        if (drain_stale[c]) begin
          drained_q[c] <= 1'b0;
        end else begin
          drained_q[c] <= !drain_diff[DRAIN_CMP_W-1];
        end
        if (arm_now && (free_ctx == CTX_W'($unsigned(c)))) begin
          held_q[c] <= 1'b1;
        end else if (release_any && (release_pick == CTX_W'($unsigned(c)))) begin
          held_q[c] <= 1'b0;
        end
      end
    end
  end

  assign plan_all_release_valid = release_valid_q;
  assign plan_all_release_ctx   = release_ctx_q;

  // RECORD SLOTS IN USE
  logic [SLOT_COUNT_W-1:0] slots_used_q;

  assign no_slot = slots_used_q == SLOTS_ALL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used_q <= '0;
    end else begin
      slots_used_q <= slots_used_q + SLOT_COUNT_W'(arm_now) - SLOT_COUNT_W'(report_plan_slot_valid);
    end
  end

  // FRAME-ENDED RANGES
  range_t [RANGE_DEPTH-1:0] range_q;
  logic [RANGE_PTR_W-1:0] range_rd_q;
  logic [RANGE_PTR_W-1:0] range_wr_q;
  logic [RANGE_PTR_W:0] range_count_q;
  logic range_push_a;
  logic range_push_b;
  range_t range_a;
  range_t range_b;
  logic range_pop;

  // WALK CONTROL
  logic [TICK_W-1:0] job_start;
  logic job_bank;
  logic [IDX_W-1:0] job_count;
  logic [TICK_W-1:0] delta_full;
  logic signed [REL_W-1:0] job_delta;
  logic [PLAN_IDX_W-1:0] cur_last;
  logic cur_remaining;

  // The frame start of a strobe in this cycle, registered from the timebase a cycle ahead.
  logic [TICK_W-1:0] job_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_start_q <= TICK_RESET + FRAME_LEAD_T;
    end else begin
      job_start_q <= tick_q + TICK_STEP + FRAME_LEAD_T;
    end
  end

  assign job_start = job_start_q;
  assign job_bank = pending_q ? !active_q : active_q;
  assign job_count = bank_valid_q[job_bank] ? bank_count_q[job_bank] : '0;
  assign delta_full = job_start - cur_start_q;
  assign job_delta = (delta_full >= TICK_W'($unsigned(
      REL_MAX
  ))) ? REL_MAX : $signed(
      REL_W'(delta_full)
  );
  assign cur_last = PLAN_IDX_W'(cur_count_q - 1'b1);
  assign cur_remaining = cur_valid_q && (idx_next < cur_count_q);

  always_comb begin
    range_push_a = 1'b0;
    range_push_b = 1'b0;
    range_a.frame = cur_frame_q;
    range_a.first = PLAN_IDX_W'(idx_next);
    range_a.last = cur_last;
    range_a.due_tick = nxt_start_q + DUE_LEAD;
    range_b.frame = nxt_frame_q;
    range_b.first = '0;
    range_b.last = PLAN_IDX_W'(nxt_count_q - 1'b1);
    range_b.due_tick = job_start + DUE_LEAD;
    if (strobe_accept) begin
      if (nxt_valid_q) begin
        range_push_a = cur_remaining;
        range_push_b = nxt_count_q != '0;
      end else if (cur_remaining && (cur_blocked_q || !dp_rst_n)) begin
        range_push_a = 1'b1;
        range_a.due_tick = job_start + DUE_LEAD;
      end
    end else if (drain_stop) begin
      range_push_a = cur_remaining;
    end
  end

  // WALK LIMITS
  logic walk_defer;
  logic walk_restart;
  logic walk_switch;
  logic signed [REL_W-1:0] cur_rel_step;
  logic signed [REL_W-1:0] switch_rel;

  assign walk_defer = strobe_accept && cur_remaining && !nxt_valid_q && !cur_blocked_q && dp_rst_n;
  assign walk_restart = strobe_accept && !walk_defer;
  assign walk_switch = !strobe_accept && drain_stop;
  assign cur_rel_step = (cur_rel_q >= REL_MAX) ? cur_rel_q : cur_rel_q + REL_STEP;
  assign switch_rel = nxt_rel_q + REL_STEP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_open_lead_q <= '0;
      rel_open_min_q <= '0;
      next_open_limit_q <= '0;
    end else begin
      logic signed [REL_W-1:0] lead_step;
      logic signed [REL_W-1:0] lead_start;
      logic signed [REL_W-1:0] lead_switch;
      logic signed [REL_W-1:0] min_step;
      logic signed [REL_W-1:0] min_start;
      logic signed [REL_W-1:0] min_switch;
      lead_step = cur_rel_step + $signed(REL_W'(guard_lead_q));
      lead_start = REL_START + $signed(REL_W'(guard_lead_q));
      lead_switch = switch_rel + $signed(REL_W'(guard_lead_q));
      min_step = cur_rel_step + $signed(REL_W'(guard_min_q));
      min_start = REL_START + $signed(REL_W'(guard_min_q));
      min_switch = switch_rel + $signed(REL_W'(guard_min_q));
      if (walk_restart) begin
        rel_open_lead_q <= lead_start;
        rel_open_min_q  <= min_start;
      end else if (walk_switch) begin
        rel_open_lead_q <= lead_switch;
        rel_open_min_q  <= min_switch;
      end else begin
        rel_open_lead_q <= lead_step;
        rel_open_min_q  <= min_step;
      end
      next_open_limit_q <= (walk_defer ? job_delta : nxt_delta_q) + $signed(REL_W'(guard_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_bank_q <= 1'b0;
      cur_frame_q <= '0;
      cur_start_q <= '0;
      cur_rel_q <= '0;
      cur_count_q <= '0;
      cur_idx_q <= '0;
      cur_blocked_q <= 1'b0;
      nxt_valid_q <= 1'b0;
      nxt_bank_q <= 1'b0;
      nxt_frame_q <= '0;
      nxt_start_q <= '0;
      nxt_rel_q <= '0;
      nxt_count_q <= '0;
      nxt_blocked_q <= 1'b0;
      nxt_delta_q <= '0;
    end else begin
      cur_rel_q <= cur_rel_step;
      nxt_rel_q <= (nxt_rel_q >= REL_MAX) ? nxt_rel_q : nxt_rel_q + REL_STEP;
      cur_blocked_q <= cur_blocked_q || !dp_rst_n;
      nxt_blocked_q <= nxt_blocked_q || !dp_rst_n;
      cur_idx_q <= idx_next;

      if (walk_defer) begin
        // The old walk drains while the new one waits.
        nxt_valid_q <= 1'b1;
        nxt_bank_q <= job_bank;
        nxt_frame_q <= frame_q + 1'b1;
        nxt_start_q <= job_start;
        nxt_rel_q <= REL_START;
        nxt_count_q <= job_count;
        nxt_blocked_q <= 1'b0;
        nxt_delta_q <= job_delta;
      end else if (strobe_accept) begin
        cur_valid_q <= 1'b1;
        cur_bank_q <= job_bank;
        cur_frame_q <= frame_q + 1'b1;
        cur_start_q <= job_start;
        cur_rel_q <= REL_START;
        cur_count_q <= job_count;
        cur_idx_q <= '0;
        cur_blocked_q <= !dp_rst_n;
        nxt_valid_q <= 1'b0;
      end else if (drain_stop) begin
        cur_bank_q <= nxt_bank_q;
        cur_frame_q <= nxt_frame_q;
        cur_start_q <= nxt_start_q;
        cur_rel_q <= switch_rel;
        cur_count_q <= nxt_count_q;
        cur_idx_q <= '0;
        cur_blocked_q <= nxt_blocked_q || !dp_rst_n;
        nxt_valid_q <= 1'b0;
      end
    end
  end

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

  // RANGE QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_rd_q <= '0;
      range_wr_q <= '0;
      range_count_q <= '0;
    end else begin
      range_rd_q <= range_rd_q + RANGE_PTR_W'(range_pop);
      range_wr_q <= range_wr_q + RANGE_PTR_W'(range_push_a) + RANGE_PTR_W'(range_push_b);
      range_count_q <= range_count_q + (RANGE_PTR_W + 1)'(range_push_a) +
          (RANGE_PTR_W + 1)'(range_push_b) - (RANGE_PTR_W + 1)'(range_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (range_push_a) begin
      range_q[range_wr_q] <= range_a;
    end
    if (range_push_b) begin
      range_q[range_wr_q+RANGE_PTR_W'(range_push_a)] <= range_b;
    end
  end

  // SCHEDULE
  logic sched_valid_q;
  jh_sched_t sched_q;
  range_t range_head;

  assign range_head = range_q[range_rd_q];
  assign range_pop  = !sched_entry_valid_q && (range_count_q != '0);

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
    plan_host_status.ctx_busy[NUM_CONTEXTS-1:0] = held_q;
  end

endmodule
