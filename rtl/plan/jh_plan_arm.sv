// Arm queues of the four rates, the arm stage and the record schedule to the report.
module jh_plan_arm
  import jh_pkg::*;
  import jh_plan_pkg::*;
#(
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter logic [3:0][ARM_LEAD_W-1:0] ARM_LEAD_TICKS = ARM_LEAD_RATE,
    parameter int QUEUE_DEPTH = ARM_QUEUE,
    parameter int REJECT_WORDS = 8 * QUEUE_DEPTH,  // rejects of one cycle per word
    parameter int REPORT_LATENCY_CYCLES = REPORT_LATENCY,
    parameter int ARM_MIN_LEAD_TICKS = ARM_MIN_LEAD,
    parameter int RESTART_WAIT_CYCLES = RESTART_CYCLES,
    parameter logic [TICK_W-1:0] TICK_RESET = '0,
    localparam int OCC_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic dp_hold,

    input logic [TICK_W-1:0] tick_q,

    // EXAMINATION
    input  logic                          queue_now,          // entry accepted in this cycle
    input  jh_rate_e                      queue_rate,
    output logic        [            3:0] queue_full,
    input  logic                          exam_valid_q,
    input  logic                          exam_queued_q,
    input  jh_status_e                    exam_status_q,
    input  logic        [     TICK_W-1:0] exam_reject_due_q,
    input  logic        [FRAME_NUM_W-1:0] exam_frame_q,
    input  logic        [ PLAN_IDX_W-1:0] exam_index_q,
    input  walk_entry_t                   exam_entry_q,
    input  logic        [     TICK_W-1:0] exam_open_tick_q,
    input  logic        [     TICK_W-1:0] exam_arm_tick_q,
    input  logic        [    GUARD_W-1:0] exam_guard_q,

    // CONTEXTS
    input  logic [NUM_CONTEXTS-1:0] held_q,
    input  logic [       CTX_W-1:0] free_ctx,
    output logic                    arm_now,
    output logic                    arm_reject,
    output logic                    take1_ctx_q,    // context on its way to the arm command
    output logic [       CTX_W-1:0] take1_ctx_id_q,

    // FRAME-ENDED RANGES
    input  logic        range_valid,
    input  plan_range_t range_head,
    output logic        range_pop,

    output logic      arm_valid_q,
    output jh_arm_t   arm_q,
    output logic      plan_report_sched_valid,
    output jh_sched_t plan_report_sched
);

  localparam int CMP_W = 24;  // queued ticks lie within 2^23 ticks of the timebase
  localparam logic [TICK_W-1:0] DUE_LEAD = TICK_W'($unsigned(
      TICKS_PER_CYCLE * REPORT_LATENCY_CYCLES
  ));
  localparam logic [TICK_W-1:0] REJECT_LEAD = TICK_W'(ARM_LEAD_TICKS[0]) + DUE_LEAD;
  localparam logic [CMP_W-1:0] ARM_LATE = CMP_W'($unsigned(ARM_MIN_LEAD_TICKS / 2));
  localparam int LOW_W = CMP_W / 2;

  // Top bit of a - b, the upper half worked out for both borrows of the lower half.
  function automatic logic diff_sign(input logic [CMP_W-1:0] a, input logic [CMP_W-1:0] b);
    logic [LOW_W:0] low;
    logic [CMP_W-LOW_W-1:0] high_borrow0;
    logic [CMP_W-LOW_W-1:0] high_borrow1;
    low = {1'b0, a[LOW_W-1:0]} - {1'b0, b[LOW_W-1:0]};
    high_borrow0 = a[CMP_W-1:LOW_W] - b[CMP_W-1:LOW_W];
    high_borrow1 = a[CMP_W-1:LOW_W] + ~b[CMP_W-1:LOW_W];
    return low[LOW_W] ? high_borrow1[CMP_W-LOW_W-1] : high_borrow0[CMP_W-LOW_W-1];
  endfunction

  // Rejects are due A_max + 2 L after a cycle's tick, which keeps them on the cycle grid.
  if (ARM_LEAD_TICKS[0][0]) begin : g_even_check
    $error("the walk's lookahead must be a whole number of cycles");
  end

  for (genvar r = 1; r < 4; r++) begin : g_lead_check
    if (ARM_LEAD_TICKS[r] > ARM_LEAD_TICKS[0]) begin : g_lead
      $error("every lookahead must be at most the walk's, the lookahead of rate code 0");
    end
  end

  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    walk_entry_t entry;
    logic [TICK_W-1:0] open_tick;
    logic [TICK_W-1:0] arm_tick;
    logic [GUARD_W-1:0] guard;
  } waiting_t;

  typedef struct packed {
    logic valid;
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    jh_status_e status;
  } reject_item_t;

  // Rejects of one cycle share a due tick, the arm stage's ahead of the walk's.
  typedef struct packed {
    logic [TICK_W-1:0] due_tick;
    reject_item_t arm;
    reject_item_t walk;
  } reject_pair_t;

  // QUEUE OCCUPANCY
  // Counted from the examination, a cycle ahead of the write, so a full queue is seen at once.
  logic [3:0][OCC_W-1:0] occ_q;
  logic [3:0] take_pick;
  logic take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q <= '0;
    end else begin
      for (int r = 0; r < 4; r++) begin
        occ_q[r] <= occ_q[r] + OCC_W'(queue_now && (queue_rate == jh_rate_e'(r))) -
            OCC_W'(take_pick[r]);
      end
    end
  end

  for (genvar r = 0; r < 4; r++) begin : g_full
    assign queue_full[r] = occ_q[r] == OCC_W'($unsigned(QUEUE_DEPTH));
  end

  // ARM QUEUES
  waiting_t push_word;
  logic [TICK_W-1:0] push_arm_tick;
  logic [3:0] push;
  logic [3:0] push_accept;
  logic [3:0] head_valid;
  waiting_t [3:0] head;

  always_comb begin
    push_word.frame = exam_frame_q;
    push_word.index = exam_index_q;
    push_word.entry = exam_entry_q;
    push_word.open_tick = exam_open_tick_q;
    push_word.arm_tick = exam_arm_tick_q;
    push_word.guard = exam_guard_q;
  end

  assign push_arm_tick = push_word.arm_tick;

  for (genvar r = 0; r < 4; r++) begin : g_queue
    assign push[r] = exam_valid_q && exam_queued_q && (exam_entry_q.fields.rate == jh_rate_e'(r));

    jh_report_fifo #(
        .DEPTH(QUEUE_DEPTH),
        .WIDTH($bits(waiting_t))
    ) u_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .push_valid (push[r]),
        .push_data  (push_word),
        .push_accept(push_accept[r]),  // the occupancy count keeps it from filling
        .pop        (take_pick[r]),
        .head_valid (head_valid[r]),
        .head_data  (head[r])
    );
  end

  // ARM STAGE
  // Of the heads whose arm tick has come, the earliest goes, ties to the lower frame and index.
  logic [3:0] due;
  logic [3:0][3:0] ahead;  // head r goes before head s
  waiting_t taken;
  logic [3:0] head_late;  // worked out for every head, beside the choice
  logic late;
  logic no_context;

  for (genvar r = 0; r < 4; r++) begin : g_due
    logic [CMP_W-1:0] lead_ticks;
    assign due[r] = head_valid[r] && !diff_sign(tick_q[CMP_W-1:0], head[r].arm_tick[CMP_W-1:0]);
    assign lead_ticks = head[r].open_tick[CMP_W-1:0] - tick_q[CMP_W-1:0];
    assign head_late[r] = $signed(lead_ticks) < $signed(ARM_LATE);
    for (genvar s = 0; s < 4; s++) begin : g_order
      if (r == s) begin : g_self
        assign ahead[r][s] = 1'b1;
      end else begin : g_other
        logic tick_equal;
        logic tick_before;
        logic [FRAME_NUM_W-1:0] frame_diff;
        assign tick_equal = head[r].arm_tick[CMP_W-1:0] == head[s].arm_tick[CMP_W-1:0];
        assign tick_before = diff_sign(head[r].arm_tick[CMP_W-1:0], head[s].arm_tick[CMP_W-1:0]);
        assign frame_diff = head[r].frame - head[s].frame;
        assign ahead[r][s] = !tick_equal ? tick_before :
            (frame_diff != '0) ? frame_diff[FRAME_NUM_W-1] : (head[r].index < head[s].index);
      end
    end
    assign take_pick[r] = due[r] && (&(ahead[r] | ~due));
  end

  // At most one head is picked, so an AND-OR takes its word.
  logic [$bits(waiting_t)-1:0] taken_bits;

  always_comb begin
    taken_bits = '0;
    for (int r = 0; r < 4; r++) begin
      taken_bits = taken_bits | ($bits(waiting_t)'(head[r]) & {$bits(waiting_t){take_pick[r]}});
    end
  end

  assign taken = waiting_t'(taken_bits);

  // RESTART
  // Select has no bin frame from before the end of the datapath reset, so an entry taken in the
  // first RESTART_WAIT_CYCLES cycles after dp_hold falls is aborted rather than started late.
  localparam int RESTART_W = $clog2(RESTART_WAIT_CYCLES + 2);
  localparam logic RESTART_NONE = RESTART_WAIT_CYCLES == 0;
  localparam logic [RESTART_W-1:0] RESTART_LAST = RESTART_W'($unsigned(RESTART_WAIT_CYCLES - 1));
  logic [RESTART_W-1:0] restart_count_q;
  logic restart_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_count_q <= '0;
      restart_done_q <= RESTART_NONE;
    end else if (dp_hold) begin
      restart_count_q <= '0;
      restart_done_q <= RESTART_NONE;
    end else if (!restart_done_q) begin
      restart_count_q <= restart_count_q + 1'b1;
      restart_done_q <= restart_count_q == RESTART_LAST;
    end
  end

  assign take = |take_pick;
  assign late = |(take_pick & head_late);
  assign no_context = &held_q;
  assign arm_now = take && !dp_hold && restart_done_q && !late && !no_context;
  assign arm_reject = take && !arm_now;

  // TAKEN ENTRY
  logic take1_q;
  jh_status_e take1_status_q;
  logic [TICK_W-1:0] take1_reject_due_q;
  // verilator lint_off UNUSEDSIGNAL
  waiting_t take1_word_q;  // its arm tick has served
  // verilator lint_on UNUSEDSIGNAL
  jh_status_e take_status;

  always_comb begin
    if (dp_hold || !restart_done_q) begin
      take_status = STATUS_ABORTED;
    end else if (late) begin
      take_status = STATUS_LATE;
    end else if (no_context) begin
      take_status = STATUS_NO_CONTEXT;
    end else begin
      take_status = STATUS_DETECTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take1_q <= 1'b0;
      take1_ctx_q <= 1'b0;
      take1_ctx_id_q <= '0;
      take1_status_q <= STATUS_DETECTED;
      take1_reject_due_q <= '0;
    end else begin
      take1_q <= take;
      take1_ctx_q <= arm_now;
      if (take) begin
        take1_ctx_id_q <= arm_now ? free_ctx : '0;
        take1_status_q <= take_status;
        take1_reject_due_q <= tick_q + REJECT_LEAD;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      take1_word_q <= taken;
    end
  end

  // ARM COMMAND
  // The aperture ticks take a stage of their own after the queue read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_q <= 1'b0;
    end else begin
      arm_valid_q <= take1_ctx_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take1_ctx_q) begin
      arm_q.ctx <= take1_ctx_id_q;
      arm_q.frame <= take1_word_q.frame;
      arm_q.index <= take1_word_q.index;
      arm_q.entry.tick <= take1_word_q.entry.tick;
      arm_q.entry.offset <= take1_word_q.entry.offset;
      arm_q.entry.bin <= take1_word_q.entry.fields.bin;
      arm_q.entry.rate <= take1_word_q.entry.fields.rate;
      arm_q.entry.modulation <= take1_word_q.entry.fields.modulation;
      arm_q.entry.length <= take1_word_q.entry.fields.length;
      arm_q.sched_tick <= take1_word_q.open_tick + TICK_W'(take1_word_q.guard);
      arm_q.open_tick <= take1_word_q.open_tick;
      arm_q.close_tick <= take1_word_q.open_tick + TICK_W'({take1_word_q.guard, 1'b0}) +
          TICK_W'(take1_word_q.entry.fields.duration);
      arm_q.guard <= take1_word_q.guard;
    end
  end

  // REJECTS IN ORDER
  reject_pair_t reject_push;
  logic reject_push_valid;
  logic reject_accept;
  logic reject_valid;
  reject_pair_t reject_head;
  logic reject_second_q;  // the head pair's arm-stage item has gone
  // verilator lint_off UNUSEDSIGNAL
  reject_item_t reject_item;  // valid by the choice that made it
  // verilator lint_on UNUSEDSIGNAL
  logic reject_send;
  logic reject_pop;

  always_comb begin
    reject_push.due_tick = (take1_q && !take1_ctx_q) ? take1_reject_due_q : exam_reject_due_q;
    reject_push.arm.valid = take1_q && !take1_ctx_q;
    reject_push.arm.frame = take1_word_q.frame;
    reject_push.arm.index = take1_word_q.index;
    reject_push.arm.status = take1_status_q;
    reject_push.walk.valid = exam_valid_q && !exam_queued_q;
    reject_push.walk.frame = exam_frame_q;
    reject_push.walk.index = exam_index_q;
    reject_push.walk.status = exam_status_q;
  end

  assign reject_push_valid = reject_push.arm.valid || reject_push.walk.valid;

  jh_report_fifo #(
      .DEPTH(REJECT_WORDS),
      .WIDTH($bits(reject_pair_t))
  ) u_rejects (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (reject_push_valid),
      .push_data  (reject_push),
      .push_accept(reject_accept),      // the backlog stays within what the arm queues held
      .pop        (reject_pop),
      .head_valid (reject_valid),
      .head_data  (reject_head)
  );

  assign reject_item = (reject_head.arm.valid && !reject_second_q) ? reject_head.arm :
      reject_head.walk;
  assign reject_send = !arm_valid_q && reject_valid;
  assign reject_pop = reject_send &&
      (reject_second_q || !reject_head.arm.valid || !reject_head.walk.valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_second_q <= 1'b0;
    end else if (reject_send) begin
      reject_second_q <= !reject_pop;
    end
  end

  // SCHEDULE
  // Armed entries go first, rejects in their order next, and frame-ended ranges in the cycles left.
  logic sched_valid_q;
  jh_sched_t sched_q;
  logic [TICK_W-1:0] armed_due;

  // A due tick is raised to the tick of its due cycle, so that records due in one cycle meet
  // the report's tie-break on frame and index whatever the parity of their close ticks.
  assign armed_due = arm_q.close_tick + DUE_LEAD + TICK_W'(arm_q.close_tick[0] ^ TICK_RESET[0]);

  assign range_pop = !arm_valid_q && !reject_valid && range_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_valid_q <= 1'b0;
    end else begin
      sched_valid_q <= arm_valid_q || reject_send || range_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (arm_valid_q) begin
      sched_q.frame <= arm_q.frame;
      sched_q.index <= arm_q.index;
      sched_q.last_index <= arm_q.index;
      sched_q.has_ctx <= 1'b1;
      sched_q.ctx <= arm_q.ctx;
      sched_q.status <= STATUS_DETECTED;
      sched_q.due_tick <= armed_due;
    end else if (reject_send) begin
      sched_q.frame <= reject_item.frame;
      sched_q.index <= reject_item.index;
      sched_q.last_index <= reject_item.index;
      sched_q.has_ctx <= 1'b0;
      sched_q.ctx <= '0;
      sched_q.status <= reject_item.status;
      sched_q.due_tick <= reject_head.due_tick;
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
