// Tick timebase, frame strobe, double-buffered time plan and the arming walk.
module jh_plan
  import jh_pkg::*;
#(
    parameter int NUM_ENTRIES = PLAN_ENTRIES,
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int FRAME_LEAD_TICKS = FRAME_LEAD,
    parameter int ARM_LEAD_TICKS = ARM_LEAD,
    parameter int REPORT_LATENCY_CYCLES = REPORT_LATENCY,
    parameter int ARM_MIN_LEAD_TICKS = ARM_MIN_LEAD,
    parameter int DURATION_SHIFT = 0,  // shortens bursts for proofs at small sizes
    parameter logic [TICK_W-1:0] TICK_RESET = '0
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,    // also sampled by the bound checker to disable its properties
    // verilator lint_on SYNCASYNCNET
    input logic dp_rst_n,

    input logic         frame_plan_strobe,
    input jh_cfg_plan_t host_plan_cfg,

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
    output logic                  plan_report_sched_valid,
    output jh_sched_t             plan_report_sched,
    input  logic                  report_plan_release_valid,
    input  logic      [CTX_W-1:0] report_plan_release_ctx
);

  localparam int ADDR_W = $clog2(NUM_ENTRIES);
  localparam int IDX_W = PLAN_COUNT_W;
  localparam int DUR_W = 21;  // ticks of the longest burst, 1,365,334
  localparam int Z_W = 23;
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
  localparam logic [Z_W-1:0] THIRD = 23'h555556;  // ceil(2^24 / 3)
  localparam logic [GUARD_W:0] ARM_LEAD_G = (GUARD_W + 1)'($unsigned(ARM_LEAD_TICKS));
  localparam logic [GUARD_W:0] ARM_MIN_G = (GUARD_W + 1)'($unsigned(ARM_MIN_LEAD_TICKS));
  localparam logic [IDX_W-1:0] ENTRIES_N = IDX_W'($unsigned(NUM_ENTRIES));
  localparam logic [LEN_W-1:0] LEN_LOW = LEN_W'($unsigned(LEN_MIN));
  localparam logic [LEN_W-1:0] LEN_HIGH = LEN_W'($unsigned(LEN_MAX));
  localparam logic [Z_W-1:0] Z_THREE = Z_W'(3);
  localparam logic [Z_W-1:0] Z_ONE = Z_W'(1);

  typedef struct packed {
    logic [BIN_IDX_W-1:0] bin;
    jh_mod_e modulation;
    jh_rate_e rate;
    logic [LEN_W-1:0] length;
    logic [DUR_W-1:0] duration;  // ceil(N x 125 D / 3) ticks
  } fields_t;

  typedef struct packed {
    logic [PLAN_TICK_W-1:0] tick;
    logic signed [OFFSET_W-1:0] offset;
    fields_t fields;
  } walk_entry_t;

  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] first;
    logic [PLAN_IDX_W-1:0] last;
    logic [TICK_W-1:0] due_tick;
  } range_t;

  // TIMEBASE
  logic [TICK_W-1:0] tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= TICK_RESET;
    end else begin
      tick_q <= tick_q + TICK_STEP;
    end
  end

  assign plan_all_tick = tick_q;

  // FRAME STROBE
  logic                   strobe_seen_q;
  logic [     TICK_W-1:0] strobe_tick_q;
  logic [     TICK_W-1:0] strobe_host_time_q;
  logic                   strobe_early_q;
  logic [FRAME_NUM_W-1:0] frame_q;
  logic [     TICK_W-1:0] strobe_gap;
  logic                   strobe_accept;
  logic                   strobe_early;

  assign strobe_gap = tick_q - strobe_tick_q;
  assign strobe_accept = frame_plan_strobe && (!strobe_seen_q || ($signed(
      strobe_gap
  ) >= $signed(
      TICK_W'(FRAME_LEAD_TICKS)
  )));
  assign strobe_early = frame_plan_strobe && !strobe_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_seen_q <= 1'b0;
      strobe_tick_q <= '0;
      strobe_host_time_q <= '0;
      strobe_early_q <= 1'b0;
      frame_q <= '0;
    end else begin
      if (strobe_accept) begin
        strobe_seen_q <= 1'b1;
        strobe_tick_q <= tick_q;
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
  logic [1:0] first_valid_q;
  walk_entry_t [1:0] first_q;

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

  // WINDOW REQUEST
  logic win_read;
  logic win_write;
  logic win_commit;
  logic win_protect;
  logic win_error;
  logic [IDX_W-1:0] win_count;
  logic [LEN_W-1:0] win_length;
  logic [RATE_W-1:0] win_rate;
  logic [Z_W-1:0] win_z;

  assign win_read = host_plan_win_valid && !host_plan_win_req.commit && !host_plan_win_req.write;
  assign win_write = host_plan_win_valid && !host_plan_win_req.commit && host_plan_win_req.write;
  assign win_commit = host_plan_win_valid && host_plan_win_req.commit;
  assign win_protect = pending_q || (cur_valid_q && (cur_bank_q != active_q));
  assign win_count = host_plan_win_req.wdata[IDX_W-1:0];
  assign win_error = (win_write && win_protect) ||
      (win_commit && (win_protect || (win_count > ENTRIES_N)));

  // Duration numerator N x 1000 + 3 x 2^r - 1, divided by 3 in the next stage.
  assign win_length = host_plan_win_req.wdata[LEN_W-1:0];
  assign win_rate = host_plan_win_req.wdata[17:16];
  assign win_z = (Z_W'(win_length) << 10) - (Z_W'(win_length) << 4) - (Z_W'(win_length) << 3) +
      (Z_THREE << win_rate) - Z_ONE;

  logic                   win1_valid_q;
  logic                   win1_read_q;
  logic                   win1_write_q;
  logic                   win1_commit_q;
  logic                   win1_error_q;
  logic [            1:0] win1_word_q;
  logic [     ADDR_W-1:0] win1_entry_q;
  logic [AXIL_DATA_W-1:0] win1_wdata_q;
  logic [        Z_W-1:0] win1_z_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win1_valid_q  <= 1'b0;
      win1_read_q   <= 1'b0;
      win1_write_q  <= 1'b0;
      win1_commit_q <= 1'b0;
      win1_error_q  <= 1'b0;
      win1_word_q   <= '0;
      win1_entry_q  <= '0;
      win1_wdata_q  <= '0;
      win1_z_q      <= '0;
    end else begin
      win1_valid_q  <= host_plan_win_valid;
      win1_read_q   <= win_read;
      win1_write_q  <= win_write && !win_error;
      win1_commit_q <= win_commit && !win_error;
      win1_error_q  <= win_error;
      if (host_plan_win_valid) begin
        win1_word_q  <= host_plan_win_req.addr[1:0];
        win1_entry_q <= host_plan_win_req.addr[ADDR_W+1:2];
        win1_wdata_q <= host_plan_win_req.wdata;
        win1_z_q     <= win_z;
      end
    end
  end

  // WINDOW ACCESS
  // The host always reaches the bank the walk does not own, so the walk's reads never wait.
  logic                  host_bank;
  // verilator lint_off UNUSEDSIGNAL
  logic    [(2*Z_W)-1:0] win1_product;  // low 24 bits are the fraction of Z / 3
  // verilator lint_on UNUSEDSIGNAL
  logic    [  DUR_W-1:0] win1_duration;
  fields_t               win1_fields;
  logic    [        2:0] win1_write_word;

  assign host_bank = cur_valid_q ? !cur_bank_q : !active_q;
  assign win1_product = (2 * Z_W)'(win1_z_q) * (2 * Z_W)'(THIRD);
  assign win1_duration = DUR_W'((win1_product[2*Z_W-1:24] >> DURATION_SHIFT) >> win1_wdata_q[17:16]);

  always_comb begin
    win1_fields.bin = win1_wdata_q[28:24];
    win1_fields.modulation = jh_mod_e'(win1_wdata_q[21:20]);
    win1_fields.rate = jh_rate_e'(win1_wdata_q[17:16]);
    win1_fields.length = win1_wdata_q[LEN_W-1:0];
    win1_fields.duration = win1_duration;
  end

  always_comb begin
    win1_write_word = '0;
    if (win1_write_q && (win1_word_q != 2'd3)) begin
      win1_write_word[win1_word_q] = 1'b1;
    end
  end

  logic       win2_valid_q;
  logic       win2_read_q;
  logic       win2_commit_q;
  logic       win2_error_q;
  logic [1:0] win2_word_q;
  logic       win2_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win2_valid_q  <= 1'b0;
      win2_read_q   <= 1'b0;
      win2_commit_q <= 1'b0;
      win2_error_q  <= 1'b0;
      win2_word_q   <= '0;
      win2_bank_q   <= 1'b0;
    end else begin
      win2_valid_q  <= win1_valid_q;
      win2_read_q   <= win1_read_q;
      win2_commit_q <= win1_commit_q;
      win2_error_q  <= win1_error_q;
      if (win1_valid_q) begin
        win2_word_q <= win1_word_q;
        win2_bank_q <= host_bank;
      end
    end
  end

  // BANKS
  logic [1:0] engine_owns;
  logic [ADDR_W-1:0] engine_addr;
  logic [1:0][PLAN_TICK_W-1:0] bank_tick;
  logic [1:0][OFFSET_W-1:0] bank_offset;
  fields_t [1:0] bank_fields;
  walk_entry_t [1:0] bank_entry;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic host_access;
    logic bank_enable;
    logic [2:0] bank_write;
    logic [ADDR_W-1:0] bank_addr;

    assign engine_owns[b] = cur_valid_q && (cur_bank_q == 1'($unsigned(b)));
    assign host_access = win1_valid_q && (host_bank == 1'($unsigned(
        b
    ))) && (win1_read_q || win1_write_q || win1_commit_q);
    assign bank_enable = engine_owns[b] || host_access;
    assign bank_write = (!engine_owns[b] && host_access) ? win1_write_word : 3'b000;
    assign bank_addr = engine_owns[b] ? engine_addr : (win1_commit_q ? '0 : win1_entry_q);

    jh_plan_bank #(
        .NUM_ENTRIES(NUM_ENTRIES),
        .DUR_W      (DUR_W)
    ) u_bank (
        .clk         (clk),
        .enable      (bank_enable),
        .write_word  (bank_write),
        .addr        (bank_addr),
        .wdata_tick  (win1_wdata_q),
        .wdata_offset(win1_wdata_q),
        .wdata_fields(win1_fields),
        .rdata_tick  (bank_tick[b]),
        .rdata_offset(bank_offset[b]),
        .rdata_fields(bank_fields[b])
    );

    assign bank_entry[b].tick   = bank_tick[b];
    assign bank_entry[b].offset = $signed(bank_offset[b]);
    assign bank_entry[b].fields = bank_fields[b];
  end

  // WINDOW RESPONSE
  walk_entry_t win2_entry;

  assign win2_entry = bank_entry[win2_bank_q];
  assign plan_host_win_valid = win2_valid_q;

  always_comb begin
    plan_host_win_rsp = '0;
    plan_host_win_rsp.error = win2_error_q;
    if (win2_read_q) begin
      case (win2_word_q)
        2'd0: plan_host_win_rsp.rdata = win2_entry.tick;
        2'd1: plan_host_win_rsp.rdata = $unsigned(win2_entry.offset);
        2'd2: begin
          plan_host_win_rsp.rdata[28:24] = win2_entry.fields.bin;
          plan_host_win_rsp.rdata[21:20] = win2_entry.fields.modulation;
          plan_host_win_rsp.rdata[17:16] = win2_entry.fields.rate;
          plan_host_win_rsp.rdata[LEN_W-1:0] = win2_entry.fields.length;
        end
        default: plan_host_win_rsp.rdata = '0;
      endcase
    end
  end

  // FIRST ENTRY OF EACH BANK
  // Entry 0 is read at commit, so a walk can examine it in its first cycle.
  logic [1:0] first_land;

  assign first_land[0] = win2_commit_q && !win2_bank_q;
  assign first_land[1] = win2_commit_q && win2_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (win1_commit_q && (host_bank == 1'($unsigned(b)))) begin
          first_valid_q[b] <= 1'b0;
        end else if (first_land[b]) begin
          first_valid_q[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (first_land[b]) begin
        first_q[b] <= bank_entry[b];
      end
    end
  end

  // HEAD OF THE WALK
  walk_entry_t head;
  logic head_valid;
  logic head_first;

  assign head_first = (cur_idx_q == '0);
  assign head = !head_first ? bank_entry[cur_bank_q] :
      (first_valid_q[cur_bank_q] ? first_q[cur_bank_q] : bank_entry[cur_bank_q]);
  assign head_valid = !head_first || first_valid_q[cur_bank_q] || first_land[cur_bank_q];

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
  logic [CTX_W-1:0] free_ctx;
  logic [IDX_W-1:0] idx_next;

  assign head_tick = $signed(REL_W'(head.tick));
  assign rel_open_lead = cur_rel_q + $signed(REL_W'(guard_lead_q));
  assign rel_open_min = cur_rel_q + $signed(REL_W'(guard_min_q));
  assign next_open_limit = nxt_delta_q + $signed(REL_W'(guard_q));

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
  assign no_context = &held_q;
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

  // CONTEXTS HELD
  logic release_valid_q;
  logic [CTX_W-1:0] release_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_ctx_q <= '0;
      held_q <= '0;
    end else begin
      release_valid_q <= report_plan_release_valid;
      if (report_plan_release_valid) begin
        release_ctx_q <= report_plan_release_ctx;
      end
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (arm_now && (free_ctx == CTX_W'($unsigned(c)))) begin
          held_q[c] <= 1'b1;
        end else if (release_valid_q && (release_ctx_q == CTX_W'($unsigned(c)))) begin
          held_q[c] <= 1'b0;
        end
      end
    end
  end

  assign plan_all_release_valid = release_valid_q;
  assign plan_all_release_ctx   = release_ctx_q;

  // ARM STAGE
  logic exam_valid_q;
  logic exam_has_ctx_q;
  jh_status_e exam_status_q;
  logic [TICK_W-1:0] exam_reject_due_q;
  logic arm_valid_q;
  jh_arm_t arm_q;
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
      arm_valid_q <= 1'b0;
    end else begin
      exam_valid_q <= examine;
      arm_valid_q  <= arm_now;
      if (examine) begin
        exam_has_ctx_q <= arm_now;
        exam_status_q <= exam_status;
        exam_reject_due_q <= tick_q + REJECT_LEAD;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (examine) begin
      arm_q.ctx <= arm_now ? free_ctx : '0;
      arm_q.frame <= cur_frame_q;
      arm_q.index <= PLAN_IDX_W'(cur_idx_q);
      arm_q.entry.tick <= head.tick;
      arm_q.entry.offset <= head.offset;
      arm_q.entry.bin <= head.fields.bin;
      arm_q.entry.rate <= head.fields.rate;
      arm_q.entry.modulation <= head.fields.modulation;
      arm_q.entry.length <= head.fields.length;
      arm_q.sched_tick <= cur_start_q + TICK_W'(head.tick);
      arm_q.open_tick <= cur_start_q + TICK_W'(head.tick) - TICK_W'(guard_q);
      arm_q.close_tick <= cur_start_q + TICK_W'(head.tick) + TICK_W'(guard_q) +
          TICK_W'(head.fields.duration);
      arm_q.guard <= guard_q;
    end
  end

  assign plan_all_arm_valid = arm_valid_q;
  assign plan_all_arm = arm_q;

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

  assign job_start = tick_q + FRAME_LEAD_T;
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
      cur_rel_q <= (cur_rel_q >= REL_MAX) ? cur_rel_q : cur_rel_q + REL_STEP;
      nxt_rel_q <= (nxt_rel_q >= REL_MAX) ? nxt_rel_q : nxt_rel_q + REL_STEP;
      cur_blocked_q <= cur_blocked_q || !dp_rst_n;
      nxt_blocked_q <= nxt_blocked_q || !dp_rst_n;
      cur_idx_q <= idx_next;

      if (strobe_accept && cur_remaining && !nxt_valid_q && !cur_blocked_q && dp_rst_n) begin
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
        cur_rel_q <= nxt_rel_q + REL_STEP;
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
      end else if (win_commit && !win_error) begin
        pending_q <= 1'b1;
        bank_valid_q[!active_q] <= 1'b1;
        bank_count_q[!active_q] <= win_count;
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
  assign range_pop  = !exam_valid_q && (range_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_valid_q <= 1'b0;
    end else begin
      sched_valid_q <= exam_valid_q || range_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (exam_valid_q) begin
      sched_q.frame <= arm_q.frame;
      sched_q.index <= arm_q.index;
      sched_q.last_index <= arm_q.index;
      sched_q.has_ctx <= exam_has_ctx_q;
      sched_q.ctx <= arm_q.ctx;
      sched_q.status <= exam_status_q;
      sched_q.due_tick <= exam_has_ctx_q ? arm_q.close_tick + DUE_LEAD : exam_reject_due_q;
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
