// Threshold and maximum search per context, outcomes and the acquisition record queue.
module jh_sob_decide
  import jh_pkg::*;
  import jh_sob_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [PIPE_W-1:0] pipe_id,

    input logic [15:0] host_sob_threshold_low,
    input logic [15:0] host_sob_threshold_high,
    input logic [ 7:0] host_sob_search_steps,

    input logic                    plan_sob_arm_valid,
    input logic [      SLOT_W-1:0] plan_sob_arm_slot,
    input logic [SAMPLE_IDX_W-1:0] plan_sob_arm_last_step,  // last eligible start index
    input logic                    plan_sob_release_valid,
    input logic [      SLOT_W-1:0] plan_sob_release_slot,

    input logic                       peak_decide_valid,
    input sob_meta_t                  peak_decide_meta,
    input logic      [   POWER_W-1:0] peak_decide_power,
    input logic      [CELL_POS_W-1:0] peak_decide_position,
    input logic      [      DB_W-1:0] metric_decide_value,

    input logic                                seg_acq_valid,
    input logic          [  TAG_W-1:0]         seg_acq_tag,
    input sob_hyp_sums_t                       seg_acq_sums,

    output logic        sob_all_outcome_valid,
    output jh_outcome_t sob_all_outcome,
    output logic        sob_acq_valid,
    output jh_sob_acq_t sob_acq_sums,
    input  logic        acq_sob_ready
);

  localparam int MUL_LATENCY = 5;  // operand registers and the four product stages
  localparam int METRIC_LATENCY = 9;
  localparam int METRIC_DELAY = METRIC_LATENCY - MUL_LATENCY - 1;  // after the decision
  localparam int THRESH_W = 16;
  localparam int SCALED_W = THRESH_W + ENERGY_W;  // |C|^2 x 2^10 against threshold x E in 1.15
  localparam int STEP_W = SAMPLE_IDX_W + 1;
  localparam bit [STEP_W-1:0] FIRST_INDEX = STEP_W'(WINDOW_LEN - 2);  // arrival -1
  localparam bit [STEP_W-1:0] ZERO_INDEX = STEP_W'(WINDOW_LEN - 1);  // arrival 0
  localparam bit [STEP_W-1:0] WINDOW_INDEX = STEP_W'(WINDOW_LEN);
  localparam bit [SAMPLE_IDX_W-1:0] START_OFFSET = SAMPLE_IDX_W'(WINDOW_LEN - 1);
  localparam logic signed [CELL_W-1:0] CELL_ONE = 1;

  // CONTEXT STATE
  logic [SLOTS_PER_PIPE-1:0] slot_armed;
  logic [SLOTS_PER_PIPE-1:0] slot_done;
  logic [SLOTS_PER_PIPE-1:0] slot_searching;
  logic [SLOTS_PER_PIPE-1:0] slot_best_high;
  logic [SLOTS_PER_PIPE-1:0] slot_pending;
  logic [SLOTS_PER_PIPE-1:0][7:0] slot_remaining;
  logic [SLOTS_PER_PIPE-1:0][STEP_W-1:0] slot_last_index;  // newest sample of the last eligible step
  logic [SLOTS_PER_PIPE-1:0][STEP_W-1:0] slot_final_index;  // one step beyond it
  logic [SLOTS_PER_PIPE-1:0][SAMPLE_IDX_W-1:0] slot_best_index;
  logic [SLOTS_PER_PIPE-1:0][CELL_POS_W-1:0] slot_best_position;
  logic [SLOTS_PER_PIPE-1:0][POWER_W-1:0] slot_best_power;
  logic [SLOTS_PER_PIPE-1:0][ENERGY_W-1:0] slot_best_energy;
  logic [SLOTS_PER_PIPE-1:0][DB_W-1:0] slot_best_metric;

  // STEP PIPELINE
  // Stage 0 is the peak output. The best of the context is read there and written back
  // at the end of stage 6, so a context's steps must be at least seven cycles apart.
  localparam int DECIDE_STAGE = MUL_LATENCY + 1;
  logic [DECIDE_STAGE:1] valid_q;
  sob_meta_t meta_q[DECIDE_STAGE+1];
  logic [POWER_W-1:0] power_q[DECIDE_STAGE+1];
  logic [CELL_POS_W-1:0] position_q[DECIDE_STAGE+1];

  assign meta_q[0] = peak_decide_meta;
  assign power_q[0] = peak_decide_power;
  assign position_q[0] = peak_decide_position;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DECIDE_STAGE-1:1], peak_decide_valid};
    end
  end

  for (genvar stage = 1; stage <= DECIDE_STAGE; stage++) begin : g_carry
    logic enable;
    if (stage == 1) begin : g_first
      assign enable = peak_decide_valid;
    end else begin : g_later
      assign enable = valid_q[stage-1];
    end
    always_ff @(posedge clk) begin
      if (enable) begin
        meta_q[stage] <= meta_q[stage-1];
        power_q[stage] <= power_q[stage-1];
        position_q[stage] <= position_q[stage-1];
      end
    end
  end

  // STAGES 1 TO 5: CROSS PRODUCTS
  // Each multiplier registers its own copies of its operands in stage 1, so the context's best
  // and the step's energy reach the limb products from flops with few loads.
  logic [ENERGY_W-1:0] step_energy;
  logic [ENERGY_W-1:0] best_energy;
  logic [POWER_W-1:0] best_power;
  logic [THRESH_W+ENERGY_W-1:0] low_product;
  logic [THRESH_W+ENERGY_W-1:0] high_product;
  logic [POWER_W+ENERGY_W-1:0] new_product;  // this step's power x best energy
  logic [POWER_W+ENERGY_W-1:0] best_product;  // best power x this step's energy
  logic [4:0] mul_enable;

  assign step_energy = peak_decide_meta.energy;
  assign best_energy = slot_best_energy[peak_decide_meta.slot];
  assign best_power = slot_best_power[peak_decide_meta.slot];
  assign mul_enable = {valid_q[4], valid_q[3], valid_q[2], valid_q[1], peak_decide_valid};

  jh_sob_wide_mul #(
      .A_W(THRESH_W),
      .B_W(ENERGY_W)
  ) u_low_mul (
      .clk    (clk),
      .a      (host_sob_threshold_low),
      .b      (step_energy),
      .enable (mul_enable),
      .product(low_product)
  );

  jh_sob_wide_mul #(
      .A_W(THRESH_W),
      .B_W(ENERGY_W)
  ) u_high_mul (
      .clk    (clk),
      .a      (host_sob_threshold_high),
      .b      (step_energy),
      .enable (mul_enable),
      .product(high_product)
  );

  jh_sob_wide_mul #(
      .A_W(POWER_W),
      .B_W(ENERGY_W)
  ) u_new_mul (
      .clk    (clk),
      .a      (peak_decide_power),
      .b      (best_energy),
      .enable (mul_enable),
      .product(new_product)
  );

  jh_sob_wide_mul #(
      .A_W(POWER_W),
      .B_W(ENERGY_W)
  ) u_best_mul (
      .clk    (clk),
      .a      (best_power),
      .b      (step_energy),
      .enable (mul_enable),
      .product(best_product)
  );

  // STAGE 6: COMPARISONS
  logic above_low_q6;
  logic above_high_q6;
  logic better_q6;
  logic [SCALED_W-1:0] power_scaled;

  assign power_scaled = SCALED_W'(power_q[MUL_LATENCY]) << 10;

  always_ff @(posedge clk) begin
    if (valid_q[MUL_LATENCY]) begin
      above_low_q6 <= power_scaled > low_product;
      above_high_q6 <= power_scaled > high_product;
      better_q6 <= new_product > best_product;
    end
  end

  // STAGE 6: DECISION
  logic [SLOT_W-1:0] slot;
  logic [STEP_W-1:0] index;
  logic [STEP_W-1:0] last_index;
  logic [STEP_W-1:0] final_index;
  logic [7:0] steps;
  logic active;
  logic in_range;
  logic final_step;
  logic opening;
  logic take;
  logic window_open;
  logic [7:0] remaining_next;
  logic window_end;
  logic [STEP_W-1:0] candidate_index;
  logic candidate_high;
  logic accept;
  logic miss;
  logic searching_next;

  assign slot = meta_q[DECIDE_STAGE].slot;
  assign index = STEP_W'(meta_q[DECIDE_STAGE].index);
  assign last_index = slot_last_index[slot];
  assign final_index = slot_final_index[slot];
  assign steps = (host_sob_search_steps == '0) ? 8'd1 : host_sob_search_steps;
  assign active = valid_q[DECIDE_STAGE] && slot_armed[slot] && !slot_done[slot];
  assign in_range = (index >= FIRST_INDEX) && (index <= final_index);
  assign final_step = index == final_index;
  assign opening = in_range && !slot_searching[slot] && above_low_q6;
  assign take = opening || (in_range && slot_searching[slot] && better_q6);
  assign window_open = in_range && (slot_searching[slot] || opening);
  assign remaining_next = opening ? steps - 8'd1 : slot_remaining[slot] - 8'd1;
  assign window_end = window_open && ((remaining_next == '0) || final_step);
  assign candidate_index = take ? index : STEP_W'(slot_best_index[slot]);
  assign candidate_high = take ? above_high_q6 : slot_best_high[slot];
  assign accept = active && window_end && candidate_high && (candidate_index >= ZERO_INDEX) &&
      (candidate_index <= last_index);
  assign miss = active && !accept && (final_step || meta_q[DECIDE_STAGE].last);
  assign searching_next = window_open && !window_end;

  // best update and acceptance reach the record queue once the metric is known
  logic [METRIC_DELAY:1] update_q;
  logic [METRIC_DELAY:1] accept_q;
  logic [SLOT_W-1:0] late_slot_q[METRIC_DELAY+1];

  assign late_slot_q[0] = slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= '0;
      accept_q <= '0;
    end else begin
      update_q <= {update_q[METRIC_DELAY-1:1], active && take};
      accept_q <= {accept_q[METRIC_DELAY-1:1], accept};
    end
  end

  for (genvar stage = 1; stage <= METRIC_DELAY; stage++) begin : g_late
    always_ff @(posedge clk) begin
      late_slot_q[stage] <= late_slot_q[stage-1];
    end
  end

  logic [SLOT_W-1:0] late_slot;
  logic issue;
  logic [SLOT_W-1:0] issue_slot;

  assign late_slot = late_slot_q[METRIC_DELAY];

  for (genvar ctx_slot = 0; ctx_slot < SLOTS_PER_PIPE; ctx_slot++) begin : g_slot
    localparam bit [SLOT_W-1:0] SLOT_ID = SLOT_W'(ctx_slot);
    logic arm_here;
    logic release_here;
    logic step_here;
    logic take_here;

    assign arm_here = plan_sob_arm_valid && (plan_sob_arm_slot == SLOT_ID);
    assign release_here = plan_sob_release_valid && (plan_sob_release_slot == SLOT_ID);
    assign step_here = active && (slot == SLOT_ID);
    assign take_here = step_here && take;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_armed[ctx_slot] <= 1'b0;
        slot_done[ctx_slot] <= 1'b0;
        slot_searching[ctx_slot] <= 1'b0;
        slot_remaining[ctx_slot] <= '0;
        slot_last_index[ctx_slot] <= '0;
        slot_final_index[ctx_slot] <= '0;
      end else if (release_here) begin
        slot_armed[ctx_slot] <= 1'b0;
        slot_done[ctx_slot] <= 1'b0;
        slot_searching[ctx_slot] <= 1'b0;
      end else if (arm_here) begin
        slot_armed[ctx_slot] <= 1'b1;
        slot_done[ctx_slot] <= 1'b0;
        slot_searching[ctx_slot] <= 1'b0;
        slot_last_index[ctx_slot] <= STEP_W'(plan_sob_arm_last_step) + ZERO_INDEX;
        slot_final_index[ctx_slot] <= STEP_W'(plan_sob_arm_last_step) + WINDOW_INDEX;
      end else if (step_here) begin
        slot_done[ctx_slot] <= accept || miss;
        slot_searching[ctx_slot] <= searching_next;
        slot_remaining[ctx_slot] <= remaining_next;
      end
    end

    // best of the open search
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_best_power[ctx_slot] <= '0;
        slot_best_energy[ctx_slot] <= '0;
        slot_best_index[ctx_slot] <= '0;
        slot_best_position[ctx_slot] <= '0;
        slot_best_high[ctx_slot] <= 1'b0;
      end else if (take_here) begin
        slot_best_power[ctx_slot] <= power_q[DECIDE_STAGE];
        slot_best_energy[ctx_slot] <= meta_q[DECIDE_STAGE].energy;
        slot_best_index[ctx_slot] <= meta_q[DECIDE_STAGE].index;
        slot_best_position[ctx_slot] <= position_q[DECIDE_STAGE];
        slot_best_high[ctx_slot] <= above_high_q6;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_best_metric[ctx_slot] <= '0;
      end else if (update_q[METRIC_DELAY] && (late_slot == SLOT_ID)) begin
        slot_best_metric[ctx_slot] <= metric_decide_value;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_pending[ctx_slot] <= 1'b0;
      end else if (release_here || arm_here || (issue && (issue_slot == SLOT_ID))) begin
        slot_pending[ctx_slot] <= 1'b0;
      end else if (accept_q[METRIC_DELAY] && (late_slot == SLOT_ID)) begin
        slot_pending[ctx_slot] <= 1'b1;
      end
    end
  end

  // OUTCOME
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sob_all_outcome_valid <= 1'b0;
    end else begin
      sob_all_outcome_valid <= accept || miss;
    end
  end

  always_ff @(posedge clk) begin
    if (accept || miss) begin
      sob_all_outcome.ctx <= {pipe_id, slot};
      sob_all_outcome.detected <= accept;
      sob_all_outcome.start_index <= accept ? SAMPLE_IDX_W'(candidate_index - ZERO_INDEX) : '0;
    end
  end

  // Cell order is hypothesis -1, 0, +1, then plain and half-cell, then DFT bin 0 to 7.
  function automatic logic signed [CELL_W-1:0] cell_of(logic [CELL_POS_W-1:0] position);
    logic signed [CELL_W-1:0] hypothesis;
    logic signed [CELL_W-1:0] bin;
    logic signed [CELL_W-1:0] half;
    hypothesis = signed'(CELL_W'(position[5:4])) - CELL_ONE;
    bin = CELL_W'(signed'(position[2:0]));
    half = signed'(CELL_W'(position[3]));
    return (hypothesis <<< 3) + (bin <<< 1) + half;
  endfunction

  // SEGMENT SUMS OF EVERY STEP, KEPT UNTIL ITS DECISION
  // The segment sums of all three hypotheses are kept, and only those of the hypothesis nearest
  // the step's strongest cell are turned into acquisition sums, in the four stages up to the
  // one after the decision. The record then tells the derotation from the cell alone.
  localparam logic signed [CELL_W-1:0] NEAR_LIMIT = 5;
  localparam int DELAY_W = $bits(sob_hyp_sums_t);
  localparam int READ_STAGE = 2;

  sob_hyp_sums_t delayed_sums;
  logic [DELAY_W-1:0] delayed_word;
  sob_seg_t [1:0][NUM_SEGMENTS-1:0] nearest_sums;
  sob_acq_pair_t winning_sums;
  logic signed [CELL_W-1:0] step_cell;
  logic [1:0] nearest_hypothesis_q;  // 0 to 2 for h = -1 to +1

  assign step_cell = cell_of(position_q[READ_STAGE]);

  always_ff @(posedge clk) begin
    if (valid_q[READ_STAGE]) begin
      if (step_cell >= NEAR_LIMIT) nearest_hypothesis_q <= 2'd2;
      else if (step_cell <= -NEAR_LIMIT) nearest_hypothesis_q <= 2'd0;
      else nearest_hypothesis_q <= 2'd1;
    end
  end

  jh_ram_1r1w #(
      .DEPTH(2 ** TAG_W),
      .WIDTH(DELAY_W)
  ) u_delay (
      .clk    (clk),
      .wr_en  (seg_acq_valid),
      .wr_addr(seg_acq_tag),
      .wr_data(DELAY_W'(seg_acq_sums)),
      .rd_en  (valid_q[READ_STAGE]),
      .rd_addr(meta_q[READ_STAGE].tag),
      .rd_data(delayed_word)
  );

  assign delayed_sums = sob_hyp_sums_t'(delayed_word);

  for (genvar phase = 0; phase < 2; phase++) begin : g_nearest
    always_comb begin
      case (nearest_hypothesis_q)
        2'd0: nearest_sums[phase] = delayed_sums[phase][0];
        2'd2: nearest_sums[phase] = delayed_sums[phase][2];
        default: nearest_sums[phase] = delayed_sums[phase][1];
      endcase
    end
  end

  jh_sob_rotate u_rotate (
      .clk    (clk),
      .enable (valid_q[READ_STAGE+4:READ_STAGE+1]),
      .sums   (nearest_sums),
      .rotated(winning_sums)
  );

  // RECORD QUEUE
  // The record of the lowest pending slot is read when the output is free or being taken.
  // A take is written a cycle after the decision, from registers, because the write address
  // and enable reach every macro of the record.
  sob_acq_pair_t record_sums;
  logic [SLOT_W-1:0] lowest_pending;

  always_comb begin
    lowest_pending = '0;
    for (int candidate = SLOTS_PER_PIPE - 1; candidate >= 0; candidate--) begin
      if (slot_pending[candidate]) lowest_pending = SLOT_W'(unsigned'(candidate));
    end
  end

  assign issue = (slot_pending != '0) && (!sob_acq_valid || acq_sob_ready);
  assign issue_slot = lowest_pending;

  jh_ram_1r1w #(
      .DEPTH(SLOTS_PER_PIPE),
      .WIDTH($bits(sob_acq_pair_t))
  ) u_record (
      .clk    (clk),
      .wr_en  (update_q[1]),
      .wr_addr(late_slot_q[1]),
      .wr_data(winning_sums),
      .rd_en  (issue),
      .rd_addr(issue_slot),
      .rd_data(record_sums)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sob_acq_valid <= 1'b0;
    end else if (issue) begin
      sob_acq_valid <= 1'b1;
    end else if (acq_sob_ready) begin
      sob_acq_valid <= 1'b0;
    end
  end

  logic [SLOT_W-1:0] record_slot;
  logic [SAMPLE_IDX_W-1:0] record_start;
  logic signed [CELL_W-1:0] record_cell;
  logic [ENERGY_W-1:0] record_energy;
  logic [DB_W-1:0] record_metric;

  always_ff @(posedge clk) begin
    if (issue) begin
      record_slot   <= issue_slot;
      record_start  <= slot_best_index[issue_slot] - START_OFFSET;
      record_cell   <= cell_of(slot_best_position[issue_slot]);
      record_energy <= slot_best_energy[issue_slot];
      record_metric <= slot_best_metric[issue_slot];
    end
  end

  assign sob_acq_sums.ctx = {pipe_id, record_slot};
  assign sob_acq_sums.start_index = record_start;
  assign sob_acq_sums.freq_cell = record_cell;
  assign sob_acq_sums.seg_on = record_sums.seg_on;
  assign sob_acq_sums.seg_mid = record_sums.seg_mid;
  assign sob_acq_sums.energy = record_energy;
  assign sob_acq_sums.metric = record_metric;

endmodule
