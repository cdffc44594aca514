// Record scheduler: due-ordered departures, the record store and the record stream.
module jh_report
  import jh_pkg::*;
#(
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int REJECT_DEPTH = 8192,
    parameter int RECORD_DEPTH = RECORD_FIFO_DEPTH,
    parameter int NUM_SLOTS = RECORD_SLOTS,  // a power of two
    parameter int ORDER_DEPTH = NUM_CONTEXTS,
    parameter int MOVE_LEAD_CYCLES = MOVE_LEAD
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,  // also sampled by the bound checker to disable its properties
    // verilator lint_on SYNCASYNCNET
    input logic host_report_dp_reset,
    input logic dp_hold,  // DATAPATH_RESET set or the datapath still in reset

    // SCHEDULE AND TIMEBASE
    input logic                   plan_report_sched_valid,
    input jh_sched_t              plan_report_sched,
    // verilator lint_off UNUSEDSIGNAL
    input logic      [TICK_W-1:0] plan_all_tick,            // only the low bits order due ticks
    // verilator lint_on UNUSEDSIGNAL

    // BURST EVENTS
    input logic [NUM_PIPES-1:0] sob_all_outcome_valid,
    input jh_outcome_t [NUM_PIPES-1:0] sob_all_outcome,
    input logic acq_all_valid,
    // verilator lint_off UNUSEDSIGNAL
    input jh_acq_result_t acq_all_result,  // only arrival and power go into records
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_PIPES-1:0] loops_report_valid,
    input jh_loop_end_t [NUM_PIPES-1:0] loops_report_end,
    input logic [NUM_LANES-1:0] demap_report_valid,
    input jh_demap_end_t [NUM_LANES-1:0] demap_report_end,
    input logic out_report_valid,
    input jh_reserve_t out_report_reserve,

    // CONTEXT RELEASE AND RECORD SLOTS
    input  logic             plan_all_release_valid,
    input  logic [CTX_W-1:0] plan_all_release_ctx,
    output logic             report_plan_slot_valid,

    // STATUS AND RECORD STREAM
    output jh_report_status_t              report_host_status,
    output logic                           m_axis_rec_tvalid,
    input  logic                           m_axis_rec_tready,
    output logic              [AXIS_W-1:0] m_axis_rec_tdata,
    output logic                           m_axis_rec_tlast
);

  // Departures are decided this many cycles before they show on the stream.
  localparam int DECIDE_LEAD = 2;
  // Due ticks are compared by their modular difference on the low bits, which is exact while
  // every due tick lies within 2^22 ticks of the timebase, as it does for any 21-bit duration.
  localparam int DUE_W = 23;
  localparam int STORE_SLOT_W = $clog2(NUM_SLOTS);
  localparam logic [DUE_W-1:0] LOOK_LEAD = DUE_W'($unsigned(TICKS_PER_CYCLE * (DECIDE_LEAD + 1)));
  localparam logic [DUE_W-1:0] MOVE_AHEAD = DUE_W'($unsigned(TICKS_PER_CYCLE * MOVE_LEAD_CYCLES));
  localparam logic [2:0] RANGE_ONE = 3'd1;
  localparam int RANGE_DEPTH = 4;
  localparam int RANGE_PTR_W = 2;
  localparam int REJECT_W = DUE_W + FRAME_NUM_W + PLAN_IDX_W + 4;
  localparam logic [STORE_SLOT_W:0] SLOTS_ALL = (STORE_SLOT_W + 1)'($unsigned(NUM_SLOTS));

  // The due list orders by frame and index, which lead the word.
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    logic [CTX_W-1:0] ctx;
    logic [STORE_SLOT_W-1:0] slot;
  } armed_t;

  typedef struct packed {
    logic [DUE_W-1:0] due;
    armed_t armed;
  } armed_due_t;

  typedef struct packed {
    logic [DUE_W-1:0] due;
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    jh_status_e status;
  } reject_t;

  typedef struct packed {
    logic [DUE_W-1:0] due;
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] first;
    logic [PLAN_IDX_W-1:0] last;
  } range_t;

  typedef struct packed {
    logic detected;
    logic dropped;
    logic aborted;
    logic signed [ARRIVAL_W-1:0] arrival;
    logic signed [FREQ_W-1:0] freq_error;
    logic signed [DB_W-1:0] power;
    logic signed [DB_W-1:0] esn0;
  } measure_t;

  function automatic logic key_before(
      input logic [DUE_W-1:0] due_a, input logic [FRAME_NUM_W-1:0] frame_a,
      input logic [PLAN_IDX_W-1:0] index_a, input logic [DUE_W-1:0] due_b,
      input logic [FRAME_NUM_W-1:0] frame_b, input logic [PLAN_IDX_W-1:0] index_b);
    logic [DUE_W-1:0] due_diff;
    logic [FRAME_NUM_W-1:0] frame_diff;
    due_diff   = due_a - due_b;
    frame_diff = frame_a - frame_b;
    if (due_diff != '0) begin
      return due_diff[DUE_W-1];
    end
    if (frame_diff != '0) begin
      return frame_diff[FRAME_NUM_W-1];
    end
    return index_a < index_b;
  endfunction

  // SCHEDULE INTAKE
  logic sched_ctx;
  logic sched_reject;
  logic sched_range;
  logic [DUE_W-1:0] sched_due;

  assign sched_ctx = plan_report_sched_valid && plan_report_sched.has_ctx;
  assign sched_range = plan_report_sched_valid && !plan_report_sched.has_ctx &&
      (plan_report_sched.status == STATUS_FRAME_ENDED);
  assign sched_reject = plan_report_sched_valid && !plan_report_sched.has_ctx && !sched_range;
  assign sched_due = plan_report_sched.due_tick[DUE_W-1:0];

  // LOOKAHEAD TIME
  logic [DUE_W-1:0] look_tick_q;  // timebase of the departure decided now
  logic [DUE_W-1:0] move_tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_tick_q <= '0;
      move_tick_q <= '0;
    end else begin
      look_tick_q <= plan_all_tick[DUE_W-1:0] + LOOK_LEAD;
      move_tick_q <= plan_all_tick[DUE_W-1:0] + LOOK_LEAD + MOVE_AHEAD;
    end
  end

  // RECORD SLOTS
  // Slots are handed out in turn after reset, and from the free list once all have been used.
  logic [STORE_SLOT_W:0] slot_init_q;
  logic [NUM_SLOTS-1:0][STORE_SLOT_W-1:0] free_q;
  logic [STORE_SLOT_W-1:0] free_rd_q;
  logic [STORE_SLOT_W-1:0] free_wr_q;
  logic slot_init_done;
  logic [STORE_SLOT_W-1:0] slot_take;
  logic slot_return;
  logic [STORE_SLOT_W-1:0] slot_return_id;
  logic [NUM_CONTEXTS-1:0][STORE_SLOT_W-1:0] ctx_slot_q;

  assign slot_init_done = slot_init_q == SLOTS_ALL;
  assign slot_take = slot_init_done ? free_q[free_rd_q] : slot_init_q[STORE_SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_init_q <= '0;
      free_rd_q   <= '0;
      free_wr_q   <= '0;
    end else begin
      if (sched_ctx) begin
        if (slot_init_done) begin
          free_rd_q <= free_rd_q + 1'b1;
        end else begin
          slot_init_q <= slot_init_q + 1'b1;
        end
      end
      if (slot_return) begin
        free_wr_q <= free_wr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_return) begin
      free_q[free_wr_q] <= slot_return_id;
    end
    if (sched_ctx) begin
      ctx_slot_q[plan_report_sched.ctx] <= slot_take;
    end
  end

  // ARMED RECORDS IN DUE ORDER
  // A record is sorted among the held contexts and moves to the queue MOVE_LEAD_CYCLES before
  // it is due, which is before its context can be armed again, so the list needs one entry per
  // context and the queue, fed in due order, stays in due order.
  logic order_valid;
  logic [DUE_W-1:0] order_due;
  armed_t order_head;
  armed_t order_insert;
  logic [DUE_W-1:0] move_wait;
  logic move;
  armed_due_t armed_push;
  logic armed_accept;
  armed_due_t armed_head;
  logic armed_valid;
  logic armed_pop;

  assign order_insert.frame = plan_report_sched.frame;
  assign order_insert.index = plan_report_sched.index;
  assign order_insert.ctx   = plan_report_sched.ctx;
  assign order_insert.slot  = slot_take;

  jh_report_order #(
      .DEPTH (ORDER_DEPTH),
      .DATA_W($bits(armed_t)),
      .DUE_W (DUE_W)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert_valid(sched_ctx),
      .insert_due  (sched_due),
      .insert_data (order_insert),
      .pop         (move),
      .head_valid  (order_valid),
      .head_due    (order_due),
      .head_data   (order_head)
  );

  assign move_wait = move_tick_q - order_due;
  assign move = order_valid && !move_wait[DUE_W-1];
  assign armed_push.due = order_due;
  assign armed_push.armed = order_head;

  jh_report_fifo #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(armed_due_t))
  ) u_armed_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (move),
      .push_data  (armed_push),
      .push_accept(armed_accept),  // never refuses, as it holds every slot
      .pop        (armed_pop),
      .head_valid (armed_valid),
      .head_data  (armed_head)
  );

  // REJECTED ENTRIES
  // Rejects are due A_max / 2 + L cycles after their rejection and the plan sends them in the
  // order of their rejection, so arrival order is due order. The queue holds that many cycles
  // of rejects plus the longest departure backlog.
  reject_t reject_push;
  reject_t reject_head;
  logic reject_valid;
  logic reject_pop;
  logic reject_accept;  // sized never to refuse, but a refusal is counted as a lost record

  assign reject_push.due = sched_due;
  assign reject_push.frame = plan_report_sched.frame;
  assign reject_push.index = plan_report_sched.index;
  assign reject_push.status = plan_report_sched.status;

  jh_report_fifo #(
      .DEPTH(REJECT_DEPTH),
      .WIDTH(REJECT_W)
  ) u_reject_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (sched_reject),
      .push_data  (reject_push),
      .push_accept(reject_accept),
      .pop        (reject_pop),
      .head_valid (reject_valid),
      .head_data  (reject_head)
  );

  // FRAME-ENDED RANGES
  range_t [RANGE_DEPTH-1:0] range_q;
  logic [RANGE_PTR_W-1:0] range_rd_q;
  logic [RANGE_PTR_W-1:0] range_wr_q;
  logic [RANGE_PTR_W:0] range_count_q;
  logic [PLAN_IDX_W-1:0] range_index_q;  // next index of the head range
  logic range_valid;
  // verilator lint_off UNUSEDSIGNAL
  range_t range_head;  // its first index is taken from the queue when it becomes the head
  // verilator lint_on UNUSEDSIGNAL
  logic range_step;
  logic range_pop;

  assign range_valid = range_count_q != '0;
  assign range_head  = range_q[range_rd_q];
  assign range_pop   = range_step && (range_index_q == range_head.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_rd_q <= '0;
      range_wr_q <= '0;
      range_count_q <= '0;
      range_index_q <= '0;
    end else begin
      range_wr_q <= range_wr_q + RANGE_PTR_W'(sched_range);
      range_rd_q <= range_rd_q + RANGE_PTR_W'(range_pop);
      range_count_q <= range_count_q + (RANGE_PTR_W + 1)'(sched_range) -
          (RANGE_PTR_W + 1)'(range_pop);
      if (range_pop) begin
        if (range_count_q > RANGE_ONE) begin
          range_index_q <= range_q[range_rd_q+1'b1].first;
        end else if (sched_range) begin
          range_index_q <= plan_report_sched.index;
        end
      end else if (range_step) begin
        range_index_q <= range_index_q + 1'b1;
      end else if (!range_valid && sched_range) begin
        range_index_q <= plan_report_sched.index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_range) begin
      range_q[range_wr_q].due   <= sched_due;
      range_q[range_wr_q].frame <= plan_report_sched.frame;
      range_q[range_wr_q].first <= plan_report_sched.index;
      range_q[range_wr_q].last  <= plan_report_sched.last_index;
    end
  end

  // MERGE AND DEPARTURE DECISION
  logic armed_first;
  logic reject_first;
  logic range_first;
  logic [DUE_W-1:0] armed_wait;
  logic [DUE_W-1:0] reject_wait;
  logic [DUE_W-1:0] range_wait;
  logic depart;

  always_comb begin
    logic armed_before_reject;
    logic armed_before_range;
    logic reject_before_range;
    armed_before_reject = key_before(
      armed_head.due,
      armed_head.armed.frame,
      armed_head.armed.index,
      reject_head.due,
      reject_head.frame,
      reject_head.index
    );
    armed_before_range = key_before(
      armed_head.due,
      armed_head.armed.frame,
      armed_head.armed.index,
      range_head.due,
      range_head.frame,
      range_index_q
    );
    reject_before_range = key_before(
      reject_head.due,
      reject_head.frame,
      reject_head.index,
      range_head.due,
      range_head.frame,
      range_index_q
    );
    armed_first = armed_valid && (!reject_valid || armed_before_reject) &&
        (!range_valid || armed_before_range);
    reject_first = reject_valid && !armed_first && (!range_valid || reject_before_range);
    range_first = range_valid && !armed_first && !reject_first;
  end

  assign armed_wait = look_tick_q - armed_head.due;
  assign reject_wait = look_tick_q - reject_head.due;
  assign range_wait = look_tick_q - range_head.due;
  assign depart = (armed_first && !armed_wait[DUE_W-1]) ||
      (reject_first && !reject_wait[DUE_W-1]) || (range_first && !range_wait[DUE_W-1]);

  assign armed_pop = depart && armed_first;
  assign reject_pop = depart && reject_first;
  assign range_step = depart && range_first;

  // DEPARTURE STAGE
  logic dep_valid_q;
  logic dep_has_ctx_q;
  logic [FRAME_NUM_W-1:0] dep_frame_q;
  logic [PLAN_IDX_W-1:0] dep_index_q;
  logic [CTX_W-1:0] dep_ctx_q;
  logic [STORE_SLOT_W-1:0] dep_slot_q;
  jh_status_e dep_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dep_valid_q <= 1'b0;
    end else begin
      dep_valid_q <= depart;
    end
  end

  always_ff @(posedge clk) begin
    if (depart) begin
      dep_has_ctx_q <= armed_first;
      if (armed_first) begin
        dep_frame_q <= armed_head.armed.frame;
        dep_index_q <= armed_head.armed.index;
        dep_ctx_q <= armed_head.armed.ctx;
        dep_slot_q <= armed_head.armed.slot;
        dep_status_q <= STATUS_DETECTED;
      end else if (reject_first) begin
        dep_frame_q <= reject_head.frame;
        dep_index_q <= reject_head.index;
        dep_ctx_q <= '0;
        dep_status_q <= reject_head.status;
      end else begin
        dep_frame_q <= range_head.frame;
        dep_index_q <= range_index_q;
        dep_ctx_q <= '0;
        dep_status_q <= STATUS_FRAME_ENDED;
      end
    end
  end

  assign slot_return = dep_valid_q && dep_has_ctx_q;
  assign slot_return_id = dep_slot_q;

  // CONTEXT MEASUREMENTS
  logic [NUM_CONTEXTS-1:0] held_q;
  logic [NUM_CONTEXTS-1:0] detected_q;
  logic [NUM_CONTEXTS-1:0] dropped_q;
  logic [NUM_CONTEXTS-1:0] aborted_q;
  logic signed [ARRIVAL_W-1:0] arrival_q[NUM_CONTEXTS];
  logic signed [DB_W-1:0] power_q[NUM_CONTEXTS];
  logic signed [FREQ_W-1:0] freq_q[NUM_CONTEXTS];
  logic signed [DB_W-1:0] esn0_q[NUM_CONTEXTS];
  logic dp_reset_q;
  logic dp_rise;
  logic [1:0] dp_rise_q;

  // DATAPATH EVENTS
  // The signal path's valids are ignored under the hold bit, so that no capture depends on
  // when the datapath reset's clear arrives. The fields beside them are read only under them.
  logic [NUM_PIPES-1:0] outcome_valid;
  logic acq_valid;
  logic [NUM_PIPES-1:0] loops_valid;
  logic [NUM_LANES-1:0] demap_valid;

  assign outcome_valid = dp_hold ? '0 : sob_all_outcome_valid;
  assign acq_valid     = acq_all_valid && !dp_hold;
  assign loops_valid   = dp_hold ? '0 : loops_report_valid;
  assign demap_valid   = dp_hold ? '0 : demap_report_valid;

  // Entries examined up to three cycles before the reset rose are scheduled after it.
  assign dp_rise = host_report_dp_reset && !dp_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_reset_q <= 1'b0;
      dp_rise_q  <= '0;
    end else begin
      dp_reset_q <= host_report_dp_reset;
      dp_rise_q  <= {dp_rise_q[0], dp_rise};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      detected_q <= '0;
      dropped_q <= '0;
      aborted_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (dp_rise && held_q[c]) begin
          aborted_q[c] <= 1'b1;
        end
      end
      if (plan_all_release_valid) begin
        held_q[plan_all_release_ctx] <= 1'b0;
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (outcome_valid[p] && sob_all_outcome[p].detected) begin
          detected_q[sob_all_outcome[p].ctx] <= 1'b1;
        end
      end
      if (out_report_valid) begin
        dropped_q[out_report_reserve.ctx] <= out_report_reserve.dropped;
      end
      if (sched_ctx) begin
        held_q[plan_report_sched.ctx] <= 1'b1;
        detected_q[plan_report_sched.ctx] <= 1'b0;
        dropped_q[plan_report_sched.ctx] <= 1'b0;
        aborted_q[plan_report_sched.ctx] <= dp_rise || (|dp_rise_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acq_valid) begin
      arrival_q[acq_all_result.ctx] <= acq_all_result.arrival;
      power_q[acq_all_result.ctx]   <= acq_all_result.power;
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (loops_valid[p]) begin
        freq_q[loops_report_end[p].ctx] <= loops_report_end[p].freq_error;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (demap_valid[l]) begin
        esn0_q[demap_report_end[l].ctx] <= demap_report_end[l].esn0;
      end
    end
  end

  // RECORD STORE
  // At its release a context's measurements are complete and move into its record's slot.
  logic copy_valid_q;
  logic [STORE_SLOT_W-1:0] copy_slot_q;
  measure_t copy_measure_q;
  measure_t store_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= plan_all_release_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_all_release_valid) begin
      copy_slot_q <= ctx_slot_q[plan_all_release_ctx];
      copy_measure_q.detected <= detected_q[plan_all_release_ctx];
      copy_measure_q.dropped <= dropped_q[plan_all_release_ctx];
      copy_measure_q.aborted <= aborted_q[plan_all_release_ctx];
      copy_measure_q.arrival <= arrival_q[plan_all_release_ctx];
      copy_measure_q.freq_error <= freq_q[plan_all_release_ctx];
      copy_measure_q.power <= power_q[plan_all_release_ctx];
      copy_measure_q.esn0 <= esn0_q[plan_all_release_ctx];
    end
  end

  jh_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(measure_t))
  ) u_store (
      .clk    (clk),
      .wr_en  (copy_valid_q),
      .wr_addr(copy_slot_q),
      .wr_data(copy_measure_q),
      .rd_en  (armed_pop),
      .rd_addr(armed_head.armed.slot),
      .rd_data(store_rdata)
  );

  // RECORD ASSEMBLY
  jh_record_t record;

  always_comb begin
    record = '0;
    record.frame = dep_frame_q;
    record.index = dep_index_q;
    record.ctx = dep_ctx_q;
    record.status = dep_status_q;
    if (dep_has_ctx_q) begin
      if (store_rdata.aborted) begin
        record.status = STATUS_ABORTED;
      end else if (store_rdata.detected) begin
        record.status = STATUS_DETECTED;
        record.dropped = store_rdata.dropped;
        record.arrival = store_rdata.arrival;
        record.freq_error = store_rdata.freq_error;
        record.power = store_rdata.power;
        record.esn0 = store_rdata.esn0;
      end else begin
        record.status = STATUS_MISSED;
      end
    end
  end

  // RECORD FIFO AND STREAM
  logic record_accept;
  logic record_pop;

  assign record_pop = m_axis_rec_tvalid && m_axis_rec_tready;

  jh_report_fifo #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH(AXIS_W)
  ) u_record_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (dep_valid_q),
      .push_data  (record),
      .push_accept(record_accept),
      .pop        (record_pop),
      .head_valid (m_axis_rec_tvalid),
      .head_data  (m_axis_rec_tdata)
  );

  assign m_axis_rec_tlast = 1'b1;

  // SLOT RETURN AND STATUS
  logic slot_valid_q;
  logic overflow_q;
  logic [15:0] lost_q;
  logic [31:0] sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      overflow_q <= 1'b0;
      lost_q <= '0;
      sent_q <= '0;
    end else begin
      slot_valid_q <= slot_return;
      if ((dep_valid_q && !record_accept) || (sched_reject && !reject_accept) ||
          (move && !armed_accept)) begin
        overflow_q <= 1'b1;
        if (lost_q != '1) begin
          lost_q <= lost_q + 1'b1;
        end
      end
      if (record_pop) begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  assign report_plan_slot_valid = slot_valid_q;

  always_comb begin
    report_host_status = '0;
    report_host_status.overflow = overflow_q;
    report_host_status.lost_records = lost_q;
    report_host_status.records_sent = sent_q;
  end

endmodule
