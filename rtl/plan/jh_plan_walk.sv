// Plan walk: the frame walked, the frames waiting behind it, examination and ended ranges.
module jh_plan_walk
  import jh_pkg::*;
  import jh_plan_pkg::*;
#(
    parameter int NUM_ENTRIES = PLAN_ENTRIES,
    parameter int FRAME_LEAD_TICKS = FRAME_LEAD,
    parameter int ARM_LEAD_MAX_TICKS = ARM_LEAD_MAX,
    parameter logic [3:0][ARM_LEAD_W-1:0] ARM_LEAD_TICKS = ARM_LEAD_RATE,
    parameter int REPORT_LATENCY_CYCLES = REPORT_LATENCY,
    parameter logic [TICK_W-1:0] TICK_RESET = '0,
    localparam int ADDR_W = $clog2(NUM_ENTRIES),
    localparam int IDX_W = PLAN_COUNT_W
) (
    input logic clk,
    input logic rst_n,
    input logic dp_hold,

    input logic [     TICK_W-1:0] tick_q,
    input logic                   strobe_accept,
    input logic [FRAME_NUM_W-1:0] frame_q,
    input logic [    GUARD_W-1:0] guard_q,
    input logic [  GUARD_W+1-1:0] guard_lead_q,   // G + A_max
    input logic [  GUARD_W+1-1:0] guard_min_q,    // G + ARM_MIN_LEAD

    // BANKS
    input  logic                                active_q,
    input  logic                                pending_q,
    input  logic        [       1:0]            bank_valid_q,
    input  logic        [       1:0][IDX_W-1:0] bank_count_q,
    input  walk_entry_t [       1:0]            bank_entry,
    input  walk_entry_t [       1:0]            first_entry,
    input  logic        [       1:0]            first_ready,
    output logic                                cur_valid_q,
    output logic                                cur_bank_q,
    output logic                                nxt_valid_q,
    output logic        [ADDR_W-1:0]            engine_addr,

    // ARM QUEUES AND SLOTS
    input  logic     [3:0] queue_full,
    input  logic           no_slot,
    output logic           queue_now,
    output jh_rate_e       queue_rate,

    // EXAMINED ENTRY
    output logic                          exam_valid_q,
    output logic                          exam_queued_q,
    output jh_status_e                    exam_status_q,
    output logic        [     TICK_W-1:0] exam_reject_due_q,
    output logic        [FRAME_NUM_W-1:0] exam_frame_q,
    output logic        [ PLAN_IDX_W-1:0] exam_index_q,
    output walk_entry_t                   exam_entry_q,
    output logic        [     TICK_W-1:0] exam_open_tick_q,
    output logic        [     TICK_W-1:0] exam_arm_tick_q,    // open tick - A(rate)
    output logic        [    GUARD_W-1:0] exam_guard_q,

    // FRAME-ENDED RANGES
    input  logic        range_pop,
    output logic        range_valid,
    output plan_range_t range_head
);

  localparam int REL_W = 36;  // tick relative to a frame start, signed
  localparam int RANGE_DEPTH = 4;
  localparam int RANGE_PTR_W = 2;
  localparam logic [TICK_W-1:0] TICK_STEP = TICK_W'($unsigned(TICKS_PER_CYCLE));
  localparam logic [TICK_W-1:0] DUE_LEAD = TICK_W'($unsigned(
      TICKS_PER_CYCLE * REPORT_LATENCY_CYCLES
  ));
  localparam logic [TICK_W-1:0] FRAME_LEAD_T = TICK_W'($unsigned(FRAME_LEAD_TICKS));
  localparam logic [TICK_W-1:0] REJECT_LEAD = TICK_W'($unsigned(ARM_LEAD_MAX_TICKS)) + DUE_LEAD;
  localparam logic signed [REL_W-1:0] REL_START = REL_W'(TICKS_PER_CYCLE - FRAME_LEAD_TICKS);
  localparam logic signed [REL_W-1:0] REL_STEP = REL_W'(TICKS_PER_CYCLE);
  localparam logic signed [REL_W-1:0] REL_MAX = {2'b01, {(REL_W - 2) {1'b0}}};
  localparam logic [LEN_W-1:0] LEN_LOW = LEN_W'($unsigned(LEN_MIN));
  localparam logic [LEN_W-1:0] LEN_HIGH = LEN_W'($unsigned(LEN_MAX));

  // WALK STATE
  logic [FRAME_NUM_W-1:0] cur_frame_q;
  logic [TICK_W-1:0] cur_start_q;  // frame start F
  logic signed [REL_W-1:0] cur_rel_q;  // timebase minus F
  logic [IDX_W-1:0] cur_count_q;
  logic [IDX_W-1:0] cur_idx_q;
  logic cur_blocked_q;

  logic nxt_bank_q;
  logic [FRAME_NUM_W-1:0] nxt_frame_q;
  logic [TICK_W-1:0] nxt_start_q;
  logic signed [REL_W-1:0] nxt_rel_q;
  logic [IDX_W-1:0] nxt_count_q;
  logic nxt_blocked_q;
  logic signed [REL_W-1:0] nxt_delta_q;  // F of the next walk minus F of this one

  // A second frame waits when a strobe comes while the walk is still behind the one before.
  logic later_valid_q;
  logic later_bank_q;
  logic [FRAME_NUM_W-1:0] later_frame_q;
  logic [TICK_W-1:0] later_start_q;
  logic signed [REL_W-1:0] later_rel_q;
  logic [IDX_W-1:0] later_count_q;
  logic later_blocked_q;

  // The walk's limits are kept as sums in their own registers, a cycle behind GUARD.
  logic signed [REL_W-1:0] rel_open_lead_q;  // cur_rel_q + G + A_max
  logic signed [REL_W-1:0] rel_open_min_q;  // cur_rel_q + G + ARM_MIN_LEAD
  logic signed [REL_W-1:0] next_open_limit_q;  // nxt_delta_q + G

  // HEAD OF THE WALK
  walk_entry_t head;
  logic head_valid;
  logic head_first;

  assign head_first = (cur_idx_q == '0);
  assign head = head_first ? first_entry[cur_bank_q] : bank_entry[cur_bank_q];
  assign head_valid = !head_first || first_ready[cur_bank_q];

  // EXAMINATION
  logic signed [REL_W-1:0] head_tick;
  logic signed [REL_W-1:0] rel_open_lead;  // timebase minus (open - A_max), relative to T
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
  logic no_room;
  logic [IDX_W-1:0] idx_next;

  assign head_tick = $signed(REL_W'(head.tick));
  assign rel_open_lead = rel_open_lead_q;
  assign rel_open_min = rel_open_min_q;
  assign next_open_limit = next_open_limit_q;

  assign exhausted = cur_idx_q >= cur_count_q;
  assign head_ok = cur_valid_q && !exhausted && head_valid;
  assign due_now = rel_open_lead >= head_tick;
  assign late = rel_open_min > head_tick;
  assign invalid = (head.fields.modulation == MOD_RSVD) ||
      (head.fields.length < LEN_LOW) || (head.fields.length > LEN_HIGH) ||
      (head.tick < PLAN_TICK_W'(guard_q));
  assign opens_past = nxt_valid_q && (head_tick >= next_open_limit);
  assign drain_stop = cur_valid_q && nxt_valid_q &&
      (exhausted || cur_blocked_q || dp_hold || (head_ok && opens_past));
  assign examine = head_ok && !cur_blocked_q && !dp_hold && due_now && !opens_past;
  assign no_room = queue_full[head.fields.rate] || no_slot;
  assign queue_now = examine && !invalid && !late && !no_room;
  assign queue_rate = head.fields.rate;
  assign idx_next = cur_idx_q + IDX_W'(examine);

  // Engine reads the entry after the head, so it is ready when the head is examined.
  assign engine_addr = (idx_next == '0) ? ADDR_W'(1) : ADDR_W'(idx_next);

  // EXAMINED ENTRY
  // The open and arm ticks are summed here, where the head comes early in the cycle, and not
  // after the examined entry's registers, where the sums fanned out to the four arm queues.
  localparam int BLOCK_W = PLAN_TICK_W / 2;
  localparam int LEAD_SUM_W = GUARD_W + 1;

  if ((PLAN_TICK_W != 2 * BLOCK_W) || (TICK_W != 3 * BLOCK_W)) begin : g_block_check
    $error("the tick sums take three blocks of half a plan tick");
  end

  // F + plan tick - offset. The offset (G, or G + A(r)) comes early from registers and the
  // head late from the bank, so the three terms are first reduced to two, the low two blocks
  // are summed with the middle one worked out for both carries in, and the high block is
  // picked among F - 1, F and F + 1 by the carry out of the low two.
  function automatic logic [TICK_W-1:0] open_sum(input logic [TICK_W-1:0] start,
                                                 input logic [PLAN_TICK_W-1:0] tick,
                                                 input logic [LEAD_SUM_W-1:0] offset);
    logic [PLAN_TICK_W-1:0] start_low;
    logic [PLAN_TICK_W-1:0] minus;  // -offset - 1 in the low blocks
    logic [PLAN_TICK_W-1:0] save_sum;
    logic [PLAN_TICK_W-1:0] save_carry;
    logic [BLOCK_W:0] low;
    logic [BLOCK_W:0] mid_carry0;
    logic [BLOCK_W:0] mid_carry1;
    logic mid_carry;
    logic [1:0] high_carry;
    logic [BLOCK_W-1:0] high;
    start_low = start[PLAN_TICK_W-1:0];
    minus = ~PLAN_TICK_W'(offset);
    save_sum = start_low ^ tick ^ minus;
    save_carry = (start_low & tick) | (start_low & minus) | (tick & minus);
    low = {1'b0, save_sum[BLOCK_W-1:0]} + {1'b0, save_carry[BLOCK_W-2:0], 1'b1};
    mid_carry0 = {1'b0, save_sum[PLAN_TICK_W-1:BLOCK_W]} +
        {1'b0, save_carry[PLAN_TICK_W-2:BLOCK_W-1]};
    mid_carry1 = {1'b0, save_sum[PLAN_TICK_W-1:BLOCK_W]} +
        {1'b0, save_carry[PLAN_TICK_W-2:BLOCK_W-1]} + (BLOCK_W + 1)'(1'b1);
    mid_carry = low[BLOCK_W];
    high_carry = 2'(save_carry[PLAN_TICK_W-1]) +
        2'(mid_carry ? mid_carry1[BLOCK_W] : mid_carry0[BLOCK_W]);
    case (high_carry)
      2'd0: high = start[TICK_W-1:PLAN_TICK_W] - BLOCK_W'(1'b1);
      2'd1: high = start[TICK_W-1:PLAN_TICK_W];
      default: high = start[TICK_W-1:PLAN_TICK_W] + BLOCK_W'(1'b1);
    endcase
    return {high, mid_carry ? mid_carry1[BLOCK_W-1:0] : mid_carry0[BLOCK_W-1:0], low[BLOCK_W-1:0]};
  endfunction

  jh_status_e exam_status;
  logic [3:0][LEAD_SUM_W-1:0] arm_offset;  // G + A(r)

  for (genvar r = 0; r < 4; r++) begin : g_arm_offset
    assign arm_offset[r] = LEAD_SUM_W'(guard_q) + LEAD_SUM_W'(ARM_LEAD_TICKS[r]);
  end

  always_comb begin
    if (invalid) begin
      exam_status = STATUS_INVALID;
    end else if (late) begin
      exam_status = STATUS_LATE;
    end else if (no_room) begin
      exam_status = STATUS_NO_CONTEXT;
    end else begin
      exam_status = STATUS_DETECTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exam_valid_q <= 1'b0;
      exam_queued_q <= 1'b0;
      exam_status_q <= STATUS_DETECTED;
      exam_reject_due_q <= '0;
    end else begin
      exam_valid_q <= examine;
      if (examine) begin
        exam_queued_q <= queue_now;
        exam_status_q <= exam_status;
        exam_reject_due_q <= tick_q + REJECT_LEAD;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (examine) begin
      exam_frame_q <= cur_frame_q;
      exam_index_q <= PLAN_IDX_W'(cur_idx_q);
      exam_entry_q <= head;
      exam_open_tick_q <= open_sum(cur_start_q, head.tick, LEAD_SUM_W'(guard_q));
      exam_arm_tick_q <= open_sum(cur_start_q, head.tick, arm_offset[head.fields.rate]);
      exam_guard_q <= guard_q;
    end
  end

  // FRAME-ENDED RANGES
  plan_range_t [RANGE_DEPTH-1:0] range_q;
  logic [RANGE_PTR_W-1:0] range_rd_q;
  logic [RANGE_PTR_W-1:0] range_wr_q;
  logic [RANGE_PTR_W:0] range_count_q;
  logic range_push;
  plan_range_t range_new;

  assign range_valid = range_count_q != '0;
  assign range_head  = range_q[range_rd_q];

  // WALK CONTROL
  logic [TICK_W-1:0] job_start;
  logic job_bank;
  logic [IDX_W-1:0] job_count;
  logic [TICK_W-1:0] delta_full;
  logic signed [REL_W-1:0] job_delta;
  logic signed [REL_W-1:0] job_limit;

  // Start difference of two walks, saturated to the relative range
  function automatic logic signed [REL_W-1:0] walk_delta(input logic [TICK_W-1:0] full);
    return (full >= TICK_W'($unsigned(REL_MAX))) ? REL_MAX : $signed(REL_W'(full));
  endfunction

  // G plus that difference, with the frame starts and G summed in one carry-save step so
  // that the subtract and the add do not run one after the other
  function automatic logic signed [REL_W-1:0] walk_limit(
      input logic [TICK_W-1:0] full, input logic [REL_W-1:0] later_start,
      input logic [REL_W-1:0] earlier_start, input logic [GUARD_W-1:0] guard);
    logic [REL_W-1:0] minus;  // -F - 1 of the earlier walk
    logic [REL_W-1:0] sum;
    logic [REL_W-2:0] carry;  // the top carry falls outside the sum
    minus = ~earlier_start;
    sum = later_start ^ minus ^ REL_W'(guard);
    carry = (later_start[REL_W-2:0] & minus[REL_W-2:0]) |
        (later_start[REL_W-2:0] & (REL_W - 1)'(guard)) |
        (minus[REL_W-2:0] & (REL_W - 1)'(guard));
    return (full >= TICK_W'($unsigned(REL_MAX))) ?
        REL_MAX + $signed(REL_W'(guard)) : $signed(sum + {carry, 1'b1});
  endfunction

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
  assign job_delta = walk_delta(delta_full);
  assign job_limit = walk_limit(delta_full, job_start[REL_W-1:0], cur_start_q[REL_W-1:0], guard_q);

  // Start of the walk after the next one
  logic [TICK_W-1:0] follow_start;
  logic [TICK_W-1:0] follow_full;
  logic signed [REL_W-1:0] follow_delta;
  logic signed [REL_W-1:0] follow_limit;

  assign follow_start = later_valid_q ? later_start_q : job_start;
  assign follow_full  = follow_start - nxt_start_q;
  assign follow_delta = walk_delta(follow_full);
  assign follow_limit = walk_limit(follow_full, follow_start[REL_W-1:0], nxt_start_q[REL_W-1:0],
                                   guard_q);

  assign cur_last = PLAN_IDX_W'(cur_count_q - 1'b1);
  assign cur_remaining = cur_valid_q && (idx_next < cur_count_q);

  // WALK STEPS
  logic walk_defer;
  logic walk_restart;
  logic walk_force;
  logic walk_switch;
  logic later_load;
  logic signed [REL_W-1:0] cur_rel_step;
  logic signed [REL_W-1:0] switch_rel;
  logic signed [REL_W-1:0] later_rel_step;

  assign walk_defer = strobe_accept && cur_remaining && !nxt_valid_q && !cur_blocked_q && !dp_hold;
  assign walk_restart = strobe_accept && !nxt_valid_q && !walk_defer;
  // Past two waiting frames the walk moves on as if it had reached the next frame start.
  assign walk_force = strobe_accept && later_valid_q;
  assign walk_switch = drain_stop || walk_force;
  assign later_load = strobe_accept && nxt_valid_q;
  assign cur_rel_step = (cur_rel_q >= REL_MAX) ? cur_rel_q : cur_rel_q + REL_STEP;
  assign switch_rel = nxt_rel_q + REL_STEP;
  assign later_rel_step = (later_rel_q >= REL_MAX) ? later_rel_q : later_rel_q + REL_STEP;

  always_comb begin
    range_push = cur_remaining && (walk_switch || walk_restart);
    range_new.frame = cur_frame_q;
    range_new.first = PLAN_IDX_W'(idx_next);
    range_new.last = cur_last;
    range_new.due_tick = (walk_restart ? job_start : nxt_start_q) + DUE_LEAD;
  end

  // WALK LIMITS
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
      if (walk_defer) begin
        next_open_limit_q <= job_limit;
      end else if (walk_switch) begin
        next_open_limit_q <= follow_limit;
      end else begin
        next_open_limit_q <= nxt_delta_q + $signed(REL_W'(guard_q));
      end
    end
  end

  // WALK STATE UPDATE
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
      later_valid_q <= 1'b0;
      later_bank_q <= 1'b0;
      later_frame_q <= '0;
      later_start_q <= '0;
      later_rel_q <= '0;
      later_count_q <= '0;
      later_blocked_q <= 1'b0;
    end else begin
      cur_rel_q <= cur_rel_step;
      nxt_rel_q <= (nxt_rel_q >= REL_MAX) ? nxt_rel_q : nxt_rel_q + REL_STEP;
      later_rel_q <= later_rel_step;
      cur_blocked_q <= cur_blocked_q || dp_hold;
      nxt_blocked_q <= nxt_blocked_q || dp_hold;
      later_blocked_q <= later_blocked_q || dp_hold;
      cur_idx_q <= idx_next;

      // walk
      if (walk_restart) begin
        cur_valid_q <= 1'b1;
        cur_bank_q <= job_bank;
        cur_frame_q <= frame_q + 1'b1;
        cur_start_q <= job_start;
        cur_rel_q <= REL_START;
        cur_count_q <= job_count;
        cur_idx_q <= '0;
        cur_blocked_q <= dp_hold;
      end else if (walk_switch) begin
        cur_bank_q <= nxt_bank_q;
        cur_frame_q <= nxt_frame_q;
        cur_start_q <= nxt_start_q;
        cur_rel_q <= switch_rel;
        cur_count_q <= nxt_count_q;
        cur_idx_q <= '0;
        cur_blocked_q <= nxt_blocked_q || dp_hold;
      end

      // next frame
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
      end else if (walk_switch) begin
        nxt_valid_q <= later_valid_q || strobe_accept;
        nxt_start_q <= follow_start;
        nxt_delta_q <= follow_delta;
        if (later_valid_q) begin
          nxt_bank_q <= later_bank_q;
          nxt_frame_q <= later_frame_q;
          nxt_rel_q <= later_rel_step;
          nxt_count_q <= later_count_q;
          nxt_blocked_q <= later_blocked_q || dp_hold;
        end else begin
          nxt_bank_q <= job_bank;
          nxt_frame_q <= frame_q + 1'b1;
          nxt_rel_q <= REL_START;
          nxt_count_q <= job_count;
          nxt_blocked_q <= dp_hold;
        end
      end

      // second waiting frame
      if (walk_switch) begin
        later_valid_q <= walk_force;
      end else if (later_load) begin
        later_valid_q <= 1'b1;
      end
      if (later_load) begin
        later_bank_q <= job_bank;
        later_frame_q <= frame_q + 1'b1;
        later_start_q <= job_start;
        later_rel_q <= REL_START;
        later_count_q <= job_count;
        later_blocked_q <= dp_hold;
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
      range_wr_q <= range_wr_q + RANGE_PTR_W'(range_push);
      range_count_q <= range_count_q + (RANGE_PTR_W + 1)'(range_push) -
          (RANGE_PTR_W + 1)'(range_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (range_push) begin
      range_q[range_wr_q] <= range_new;
    end
  end

endmodule
