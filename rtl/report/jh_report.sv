// Record scheduler: due-ordered departures, record assembly and the record stream.
module jh_report
  import jh_pkg::*;
#(
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int REJECT_DEPTH = 8192,
    parameter int RECORD_DEPTH = RECORD_FIFO_DEPTH
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,  // also sampled by the bound checker to disable its properties
    // verilator lint_on SYNCASYNCNET
    input logic host_report_dp_reset,

    // SCHEDULE AND TIMEBASE
    input logic                   plan_report_sched_valid,
    input jh_sched_t              plan_report_sched,
    input logic      [TICK_W-1:0] plan_all_tick,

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

    // RELEASE, STATUS AND RECORD STREAM
    output logic                           report_plan_release_valid,
    output logic              [ CTX_W-1:0] report_plan_release_ctx,
    output jh_report_status_t              report_host_status,
    output logic                           m_axis_rec_tvalid,
    input  logic                           m_axis_rec_tready,
    output logic              [AXIS_W-1:0] m_axis_rec_tdata,
    output logic                           m_axis_rec_tlast
);

  // Departures are decided this many cycles before they show on the stream.
  localparam int DECIDE_LEAD = 2;
  localparam logic [TICK_W-1:0] LOOK_LEAD = TICK_W'($unsigned(TICKS_PER_CYCLE * (DECIDE_LEAD + 1)));
  localparam logic [2:0] RANGE_ONE = 3'd1;
  localparam int RANGE_DEPTH = 4;
  localparam int RANGE_PTR_W = 2;
  localparam int ORDER_DATA_W = FRAME_NUM_W + PLAN_IDX_W + CTX_W;
  localparam int REJECT_W = TICK_W + FRAME_NUM_W + PLAN_IDX_W + 4;

  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    logic [CTX_W-1:0] ctx;
  } order_data_t;

  typedef struct packed {
    logic [TICK_W-1:0] due_tick;
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    jh_status_e status;
  } reject_t;

  typedef struct packed {
    logic [TICK_W-1:0] due_tick;
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] first;
    logic [PLAN_IDX_W-1:0] last;
  } range_t;

  function automatic logic key_before(
      input logic [TICK_W-1:0] due_a, input logic [FRAME_NUM_W-1:0] frame_a,
      input logic [PLAN_IDX_W-1:0] index_a, input logic [TICK_W-1:0] due_b,
      input logic [FRAME_NUM_W-1:0] frame_b, input logic [PLAN_IDX_W-1:0] index_b);
    logic [TICK_W-1:0] due_diff;
    logic [FRAME_NUM_W-1:0] frame_diff;
    due_diff   = due_a - due_b;
    frame_diff = frame_a - frame_b;
    if (due_diff != '0) begin
      return due_diff[TICK_W-1];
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

  assign sched_ctx = plan_report_sched_valid && plan_report_sched.has_ctx;
  assign sched_range = plan_report_sched_valid && !plan_report_sched.has_ctx &&
      (plan_report_sched.status == STATUS_FRAME_ENDED);
  assign sched_reject = plan_report_sched_valid && !plan_report_sched.has_ctx && !sched_range;

  // LOOKAHEAD TIME
  logic [TICK_W-1:0] look_tick_q;  // timebase of the departure decided now

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_tick_q <= '0;
    end else begin
      look_tick_q <= plan_all_tick + LOOK_LEAD;
    end
  end

  // CONTEXT DUE LIST
  logic order_pop;
  logic order_valid;
  logic [TICK_W-1:0] order_due;
  order_data_t order_head;
  order_data_t order_insert;

  assign order_insert.frame = plan_report_sched.frame;
  assign order_insert.index = plan_report_sched.index;
  assign order_insert.ctx   = plan_report_sched.ctx;

  jh_report_order #(
      .DEPTH (NUM_CONTEXTS),
      .DATA_W(ORDER_DATA_W)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert_valid(sched_ctx),
      .insert_due  (plan_report_sched.due_tick),
      .insert_data (order_insert),
      .pop         (order_pop),
      .head_valid  (order_valid),
      .head_due    (order_due),
      .head_data   (order_head)
  );

  // REJECTED ENTRIES
  // Rejects are due a fixed time after their examination, so arrival order is due order.
  reject_t reject_push;
  reject_t reject_head;
  logic reject_valid;
  logic reject_pop;
  logic reject_accept;  // sized never to refuse, but a refusal is counted as a lost record

  assign reject_push.due_tick = plan_report_sched.due_tick;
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
      range_q[range_wr_q].due_tick <= plan_report_sched.due_tick;
      range_q[range_wr_q].frame <= plan_report_sched.frame;
      range_q[range_wr_q].first <= plan_report_sched.index;
      range_q[range_wr_q].last <= plan_report_sched.last_index;
    end
  end

  // MERGE AND DEPARTURE DECISION
  logic order_first;
  logic reject_first;
  logic range_first;
  logic [TICK_W-1:0] order_wait;
  logic [TICK_W-1:0] reject_wait;
  logic [TICK_W-1:0] range_wait;
  logic depart;

  always_comb begin
    logic order_before_reject;
    logic order_before_range;
    logic reject_before_range;
    order_before_reject = key_before(
      order_due,
      order_head.frame,
      order_head.index,
      reject_head.due_tick,
      reject_head.frame,
      reject_head.index
    );
    order_before_range = key_before(
      order_due,
      order_head.frame,
      order_head.index,
      range_head.due_tick,
      range_head.frame,
      range_index_q
    );
    reject_before_range = key_before(
      reject_head.due_tick,
      reject_head.frame,
      reject_head.index,
      range_head.due_tick,
      range_head.frame,
      range_index_q
    );
    order_first = order_valid && (!reject_valid || order_before_reject) &&
        (!range_valid || order_before_range);
    reject_first = reject_valid && !order_first && (!range_valid || reject_before_range);
    range_first = range_valid && !order_first && !reject_first;
  end

  assign order_wait = look_tick_q - order_due;
  assign reject_wait = look_tick_q - reject_head.due_tick;
  assign range_wait = look_tick_q - range_head.due_tick;
  assign depart = (order_first && !order_wait[TICK_W-1]) ||
      (reject_first && !reject_wait[TICK_W-1]) || (range_first && !range_wait[TICK_W-1]);

  assign order_pop = depart && order_first;
  assign reject_pop = depart && reject_first;
  assign range_step = depart && range_first;

  // DEPARTURE STAGE
  logic dep_valid_q;
  logic dep_has_ctx_q;
  logic [FRAME_NUM_W-1:0] dep_frame_q;
  logic [PLAN_IDX_W-1:0] dep_index_q;
  logic [CTX_W-1:0] dep_ctx_q;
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
      dep_has_ctx_q <= order_first;
      if (order_first) begin
        dep_frame_q <= order_head.frame;
        dep_index_q <= order_head.index;
        dep_ctx_q <= order_head.ctx;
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
  logic dp_rise_q;

  // An arm issued in the cycle before the reset rose is scheduled one cycle after it.
  assign dp_rise = host_report_dp_reset && !dp_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_reset_q <= 1'b0;
      dp_rise_q  <= 1'b0;
    end else begin
      dp_reset_q <= host_report_dp_reset;
      dp_rise_q  <= dp_rise;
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
        if (dep_valid_q && dep_has_ctx_q && (dep_ctx_q == CTX_W'($unsigned(c)))) begin
          held_q[c] <= 1'b0;
        end
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (sob_all_outcome_valid[p] && sob_all_outcome[p].detected) begin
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
        aborted_q[plan_report_sched.ctx] <= dp_rise || dp_rise_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acq_all_valid) begin
      arrival_q[acq_all_result.ctx] <= acq_all_result.arrival;
      power_q[acq_all_result.ctx]   <= acq_all_result.power;
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (loops_report_valid[p]) begin
        freq_q[loops_report_end[p].ctx] <= loops_report_end[p].freq_error;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (demap_report_valid[l]) begin
        esn0_q[demap_report_end[l].ctx] <= demap_report_end[l].esn0;
      end
    end
  end

  // RECORD ASSEMBLY
  jh_record_t record;

  always_comb begin
    record = '0;
    record.frame = dep_frame_q;
    record.index = dep_index_q;
    record.ctx = dep_ctx_q;
    record.status = dep_status_q;
    if (dep_has_ctx_q) begin
      if (aborted_q[dep_ctx_q]) begin
        record.status = STATUS_ABORTED;
      end else if (detected_q[dep_ctx_q]) begin
        record.status = STATUS_DETECTED;
        record.dropped = dropped_q[dep_ctx_q];
        record.arrival = arrival_q[dep_ctx_q];
        record.freq_error = freq_q[dep_ctx_q];
        record.power = power_q[dep_ctx_q];
        record.esn0 = esn0_q[dep_ctx_q];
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

  // RELEASE AND STATUS
  logic release_valid_q;
  logic [CTX_W-1:0] release_ctx_q;
  logic overflow_q;
  logic [15:0] lost_q;
  logic [31:0] sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_ctx_q <= '0;
      overflow_q <= 1'b0;
      lost_q <= '0;
      sent_q <= '0;
    end else begin
      release_valid_q <= dep_valid_q && dep_has_ctx_q;
      if (dep_valid_q && dep_has_ctx_q) begin
        release_ctx_q <= dep_ctx_q;
      end
      if ((dep_valid_q && !record_accept) || (sched_reject && !reject_accept)) begin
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

  assign report_plan_release_valid = release_valid_q;
  assign report_plan_release_ctx   = release_ctx_q;

  always_comb begin
    report_host_status = '0;
    report_host_status.overflow = overflow_q;
    report_host_status.lost_records = lost_q;
    report_host_status.records_sent = sent_q;
  end

endmodule
