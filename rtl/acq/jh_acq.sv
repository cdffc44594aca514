// Open-loop phase, frequency, timing and level estimates from the preamble sums.
module jh_acq
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        [NUM_PIPES-1:0] sob_acq_valid,
    input  jh_sob_acq_t [NUM_PIPES-1:0] sob_acq_sums,
    output logic        [NUM_PIPES-1:0] acq_sob_ready,

    input logic    plan_all_arm_valid,
    // only the context, rate and ticks of the arm command are kept
    // verilator lint_off UNUSEDSIGNAL
    input jh_arm_t plan_all_arm,
    // verilator lint_on UNUSEDSIGNAL
    // the release is watched by the checker only
    // verilator lint_off UNUSEDSIGNAL
    input logic             plan_all_release_valid,
    input logic [CTX_W-1:0] plan_all_release_ctx,
    // verilator lint_on UNUSEDSIGNAL

    input logic [GAIN_W-1:0] host_acq_gain_ref,

    output logic           acq_all_valid,
    output jh_acq_result_t acq_all_result
);

  localparam int unsigned SEGS = 8;
  localparam int unsigned PIPES = NUM_PIPES;
  localparam int unsigned SUM_BITS = ACQ_SUM_W;
  localparam int unsigned ENERGY_BITS = ENERGY_W;
  localparam int NORM_W = 16;  // block-normalized sums
  localparam int PROD_W = 2 * NORM_W;
  localparam int ACC_W = 40;
  localparam int CORDIC_IN_W = 25;
  localparam int CORDIC_ITER = 16;
  localparam int unsigned CORDIC_STEPS = CORDIC_ITER;
  localparam int MAG_W = CORDIC_IN_W + 2;
  localparam int GUARD_DIFF_W = 16;
  localparam logic [GUARD_DIFF_W+16:0] GUARD_SCALE = 50332;  // 768 / 1000 x 2^16, guard ticks to 1/256 symbol at D = 8
  localparam logic signed [5:0] NORM_MAX_BIT = 14;
  localparam int ENERGY_MANT_W = 16;
  localparam logic [5:0] ENERGY_TOP = 6'(ENERGY_W - 1);
  localparam logic [GUARD_DIFF_W+20:0] GUARD_ROUND = 1 << 15;
  localparam logic signed [CELL_W-1:0] NEAR_LIMIT = 5;

  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // CONTEXT COPY OF THE ARM COMMAND
  logic [NUM_CTX-1:0][GUARD_DIFF_W-1:0] ctx_guard_q;
  logic [NUM_CTX-1:0][RATE_W-1:0] ctx_rate_q;

  always_ff @(posedge clk) begin
    if (plan_all_arm_valid) begin
      ctx_guard_q[plan_all_arm.ctx] <= GUARD_DIFF_W'(plan_all_arm.sched_tick - plan_all_arm.open_tick);
      ctx_rate_q[plan_all_arm.ctx] <= plan_all_arm.entry.rate;
    end
  end

  // ROUND-ROBIN ACCEPT, AT MOST ONE SET EVERY TWO CYCLES
  logic [PIPE_W-1:0] rr_next_q;
  logic accept_gap_q;
  logic running_q;  // low in reset and in the first cycle after it
  logic [NUM_PIPES-1:0] grant;
  logic [PIPE_W-1:0] grant_pipe;
  logic accept;
  logic found;
  logic [PIPE_W-1:0] candidate;

  always_comb begin
    grant = '0;
    grant_pipe = '0;
    candidate = '0;
    found = 1'b0;
    if (running_q && !accept_gap_q) begin
      for (int unsigned i = 0; i < PIPES; i++) begin
        candidate = rr_next_q + PIPE_W'(i);
        if (!found && sob_acq_valid[candidate]) begin
          grant_pipe = candidate;
          found = 1'b1;
        end
      end
      grant[grant_pipe] = found;
    end
  end

  assign acq_sob_ready = grant;
  assign accept = |grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next_q <= '0;
      accept_gap_q <= 1'b0;
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      accept_gap_q <= accept;
      if (accept) rr_next_q <= grant_pipe + 1'b1;
    end
  end

  // VALID CHAIN BEFORE THE CORDIC
  localparam int PRE_STAGES = 9;
  logic [PRE_STAGES:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[PRE_STAGES-1:1], accept};
  end

  // STAGE 1: CAPTURE
  jh_sob_acq_t sums_q1;

  always_ff @(posedge clk) begin
    if (accept) sums_q1 <= sob_acq_sums[grant_pipe];
  end

  // STAGE 2: MAGNITUDE SPAN, ENERGY LEADING ONE, GUARD PRODUCT
  jh_sob_acq_t sums_q2;
  logic [ACQ_SUM_W-1:0] span_q2;
  logic [5:0] energy_lead_q2;
  logic [GUARD_DIFF_W+16:0] guard_product_q2;
  logic [RATE_W-1:0] rate_q2;
  logic [ACQ_SUM_W-1:0] span;
  logic [5:0] energy_lead;

  always_comb begin
    span = '0;
    for (int unsigned k = 0; k < SEGS; k++) begin
      span |= unsigned'(sums_q1.seg_on[k].re) ^ {ACQ_SUM_W{sums_q1.seg_on[k].re[ACQ_SUM_W-1]}};
      span |= unsigned'(sums_q1.seg_on[k].im) ^ {ACQ_SUM_W{sums_q1.seg_on[k].im[ACQ_SUM_W-1]}};
      span |= unsigned'(sums_q1.seg_mid[k].re) ^ {ACQ_SUM_W{sums_q1.seg_mid[k].re[ACQ_SUM_W-1]}};
      span |= unsigned'(sums_q1.seg_mid[k].im) ^ {ACQ_SUM_W{sums_q1.seg_mid[k].im[ACQ_SUM_W-1]}};
    end
    energy_lead = '0;
    for (int unsigned b = 0; b < ENERGY_BITS; b++) begin
      if (sums_q1.energy[b]) energy_lead = 6'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      sums_q2 <= sums_q1;
      span_q2 <= span;
      energy_lead_q2 <= energy_lead;
      guard_product_q2 <= (GUARD_DIFF_W + 17)'(ctx_guard_q[sums_q1.ctx]) * GUARD_SCALE;
      rate_q2 <= ctx_rate_q[sums_q1.ctx];
    end
  end

  // STAGE 3: BLOCK SHIFT, ENERGY MANTISSA, GUARD TERM
  // metric and energy are done with after stage 2
  // verilator lint_off UNUSEDSIGNAL
  jh_sob_acq_t sums_q3;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [5:0] shift_q3;
  logic [5:0] energy_lead_q3;
  logic [ENERGY_MANT_W-1:0] energy_mant_q3;
  logic [ARRIVAL_W-1:0] guard_term_q3;
  logic signed [5:0] shift;
  // the energy mantissa keeps 16 bits
  // verilator lint_off UNUSEDSIGNAL
  logic [ENERGY_W-1:0] energy_aligned;
  // verilator lint_on UNUSEDSIGNAL
  logic [GUARD_DIFF_W+20:0] guard_scaled;

  always_comb begin
    shift = -NORM_MAX_BIT;
    for (int unsigned b = 0; b < SUM_BITS; b++) begin
      if (span_q2[b]) shift = signed'(6'(b)) - NORM_MAX_BIT;
    end
    energy_aligned = sums_q2.energy << (ENERGY_TOP - energy_lead_q2);
    guard_scaled   = ((GUARD_DIFF_W + 21)'(guard_product_q2) << rate_q2) + GUARD_ROUND;
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      sums_q3 <= sums_q2;
      shift_q3 <= shift;
      energy_lead_q3 <= energy_lead_q2;
      energy_mant_q3 <= energy_aligned[ENERGY_W-1-:ENERGY_MANT_W];
      guard_term_q3 <= ARRIVAL_W'(guard_scaled >> 16);
    end
  end

  // STAGE 4: NORMALIZED SUMS AND TWIDDLES
  norm_t [SEGS-1:0] on_re_q4;
  norm_t [SEGS-1:0] on_im_q4;
  norm_t [SEGS-1:0] mid_re_q4;
  norm_t [SEGS-1:0] mid_im_q4;
  norm_t [SEGS-1:0] cos_q4;
  norm_t [SEGS-1:0] sin_q4;
  logic signed [CELL_W-1:0] cell_q4;
  logic [SAMPLE_IDX_W-1:0] start_q4;
  logic [CTX_W-1:0] ctx_q4;
  logic signed [5:0] shift_q4;
  logic [5:0] energy_lead_q4;
  logic [ENERGY_MANT_W-1:0] energy_mant_q4;
  logic [ARRIVAL_W-1:0] guard_term_q4;

  // block shift, right for a positive amount and left for a negative one
  function automatic norm_t normalize(logic signed [ACQ_SUM_W-1:0] value,
                                      logic signed [5:0] amount);
    if (amount < 0) normalize = norm_t'(value <<< (-amount));
    else normalize = norm_t'(value >>> amount);
  endfunction

  // cos of 2 pi m / 16 in Q1.14
  function automatic norm_t twiddle_cos(logic [3:0] m);
    case (m)
      4'd0: twiddle_cos = norm_t'(16384);
      4'd1, 4'd15: twiddle_cos = norm_t'(15137);
      4'd2, 4'd14: twiddle_cos = norm_t'(11585);
      4'd3, 4'd13: twiddle_cos = norm_t'(6270);
      4'd4, 4'd12: twiddle_cos = norm_t'(0);
      4'd5, 4'd11: twiddle_cos = -norm_t'(6270);
      4'd6, 4'd10: twiddle_cos = -norm_t'(11585);
      4'd7, 4'd9: twiddle_cos = -norm_t'(15137);
      default: twiddle_cos = -norm_t'(16384);
    endcase
  endfunction

  // The sums arrive derotated by the hypothesis nearest the cell, h = -1 for cells up to -5 and
  // +1 from 5, so only the residual r = cell - 8 h turns from segment to segment.
  logic [3:0] residual_turn;

  assign residual_turn = {
    sums_q3.freq_cell[3] ^ (sums_q3.freq_cell >= NEAR_LIMIT || sums_q3.freq_cell <= -NEAR_LIMIT),
    sums_q3.freq_cell[2:0]
  };

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int unsigned k = 0; k < SEGS; k++) begin
        on_re_q4[k]  <= normalize(sums_q3.seg_on[k].re, shift_q3);
        on_im_q4[k]  <= normalize(sums_q3.seg_on[k].im, shift_q3);
        mid_re_q4[k] <= normalize(sums_q3.seg_mid[k].re, shift_q3);
        mid_im_q4[k] <= normalize(sums_q3.seg_mid[k].im, shift_q3);
        cos_q4[k]    <= twiddle_cos(residual_turn * 4'(k));
        sin_q4[k]    <= twiddle_cos(residual_turn * 4'(k) - 4'd4);
      end
      cell_q4 <= sums_q3.freq_cell;
      start_q4 <= sums_q3.start_index;
      ctx_q4 <= sums_q3.ctx;
      shift_q4 <= shift_q3;
      energy_lead_q4 <= energy_lead_q3;
      energy_mant_q4 <= energy_mant_q3;
      guard_term_q4 <= guard_term_q3;
    end
  end

  // STAGES 5 AND 6: PRODUCTS
  // Each product is split on the low byte of its second operand, and the halves are added in
  // the next stage, because a whole 16 by 16 product with these loads misses the clock.
  localparam int unsigned KINDS = 12;
  localparam int LOW_W = 8;
  localparam int LOW_PROD_W = NORM_W + LOW_W + 1;
  localparam int HIGH_PROD_W = 2 * NORM_W - LOW_W;
  localparam int unsigned SLOPE_RR = 0;
  localparam int unsigned SLOPE_II = 1;
  localparam int unsigned SLOPE_IR = 2;
  localparam int unsigned SLOPE_RI = 3;
  localparam int unsigned TIMING_RR = 4;
  localparam int unsigned TIMING_II = 5;
  localparam int unsigned POWER_RR = 6;
  localparam int unsigned POWER_II = 7;
  localparam int unsigned ROT_RC = 8;
  localparam int unsigned ROT_IS = 9;
  localparam int unsigned ROT_IC = 10;
  localparam int unsigned ROT_RS = 11;

  norm_t [KINDS-1:0][SEGS-1:0] first_operand;
  norm_t [KINDS-1:0][SEGS-1:0] second_operand;
  logic signed [LOW_PROD_W-1:0] low_q5[KINDS][SEGS];
  logic signed [HIGH_PROD_W-1:0] high_q5[KINDS][SEGS];
  prod_t [KINDS-1:0][SEGS-1:0] product_q6;

  // the slope pairs stop at the seventh segment
  always_comb begin
    first_operand  = '0;
    second_operand = '0;
    for (int unsigned k = 0; k < SEGS - 1; k++) begin
      first_operand[SLOPE_RR][k]  = on_re_q4[k+1];
      second_operand[SLOPE_RR][k] = on_re_q4[k];
      first_operand[SLOPE_II][k]  = on_im_q4[k+1];
      second_operand[SLOPE_II][k] = on_im_q4[k];
      first_operand[SLOPE_IR][k]  = on_im_q4[k+1];
      second_operand[SLOPE_IR][k] = on_re_q4[k];
      first_operand[SLOPE_RI][k]  = on_re_q4[k+1];
      second_operand[SLOPE_RI][k] = on_im_q4[k];
    end
    for (int unsigned k = 0; k < SEGS; k++) begin
      first_operand[TIMING_RR][k]  = mid_re_q4[k];
      second_operand[TIMING_RR][k] = on_re_q4[k];
      first_operand[TIMING_II][k]  = mid_im_q4[k];
      second_operand[TIMING_II][k] = on_im_q4[k];
      first_operand[POWER_RR][k]   = on_re_q4[k];
      second_operand[POWER_RR][k]  = on_re_q4[k];
      first_operand[POWER_II][k]   = on_im_q4[k];
      second_operand[POWER_II][k]  = on_im_q4[k];
      first_operand[ROT_RC][k]     = on_re_q4[k];
      second_operand[ROT_RC][k]    = cos_q4[k];
      first_operand[ROT_IS][k]     = on_im_q4[k];
      second_operand[ROT_IS][k]    = sin_q4[k];
      first_operand[ROT_IC][k]     = on_im_q4[k];
      second_operand[ROT_IC][k]    = cos_q4[k];
      first_operand[ROT_RS][k]     = on_re_q4[k];
      second_operand[ROT_RS][k]    = sin_q4[k];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int unsigned m = 0; m < KINDS; m++) begin
        for (int unsigned k = 0; k < SEGS; k++) begin
          low_q5[m][k] <= LOW_PROD_W'(first_operand[m][k]) *
              LOW_PROD_W'(signed'({1'b0, second_operand[m][k][LOW_W-1:0]}));
          high_q5[m][k] <= HIGH_PROD_W'(first_operand[m][k]) *
              HIGH_PROD_W'(signed'(second_operand[m][k][NORM_W-1:LOW_W]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int unsigned m = 0; m < KINDS; m++) begin
        for (int unsigned k = 0; k < SEGS; k++) begin
          product_q6[m][k] <= (prod_t'(high_q5[m][k]) <<< LOW_W) + prod_t'(low_q5[m][k]);
        end
      end
    end
  end

  // STAGE 7: WEIGHTED TERMS
  localparam int unsigned TERMS = 2 * SEGS;
  localparam int unsigned GROUPS = TERMS / 4;
  localparam int unsigned QTY = 6;  // slope re and im, timing num and den, rotated re and im
  acc_t [QTY-1:0][TERMS-1:0] terms;
  acc_t [QTY-1:0][TERMS-1:0] terms_q7;
  acc_t [QTY-1:0][GROUPS-1:0] partial_q8;
  acc_t [QTY-1:0] total_q9;

  // Parabolic weights of 7, 12, 15, 16, 15, 12 and 7 sixteenths on the segment products give
  // the minimum-variance combination of the phase steps, where equal weights keep only the ends.
  function automatic acc_t weighted(prod_t value, int unsigned k);
    acc_t wide;
    wide = acc_t'(value);
    case (k)
      0, 6: weighted = (wide <<< 3) - wide;
      1, 5: weighted = (wide <<< 3) + (wide <<< 2);
      2, 4: weighted = (wide <<< 4) - wide;
      default: weighted = wide <<< 4;
    endcase
  endfunction

  always_comb begin
    terms = '0;
    for (int unsigned k = 0; k < SEGS - 1; k++) begin
      terms[0][2*k]   = weighted(product_q6[SLOPE_RR][k], k);
      terms[0][2*k+1] = weighted(product_q6[SLOPE_II][k], k);
      terms[1][2*k]   = weighted(product_q6[SLOPE_IR][k], k);
      terms[1][2*k+1] = -weighted(product_q6[SLOPE_RI][k], k);
    end
    for (int unsigned k = 0; k < SEGS; k++) begin
      terms[2][2*k]   = acc_t'(product_q6[TIMING_RR][k]);
      terms[2][2*k+1] = acc_t'(product_q6[TIMING_II][k]);
      terms[3][2*k]   = acc_t'(product_q6[POWER_RR][k]);
      terms[3][2*k+1] = acc_t'(product_q6[POWER_II][k]);
      terms[4][2*k]   = acc_t'(product_q6[ROT_RC][k]);
      terms[4][2*k+1] = acc_t'(product_q6[ROT_IS][k]);
      terms[5][2*k]   = acc_t'(product_q6[ROT_IC][k]);
      terms[5][2*k+1] = -acc_t'(product_q6[ROT_RS][k]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) terms_q7 <= terms;
  end

  // STAGES 8 AND 9: ADDER TREES, FOUR TERMS PER STAGE
  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      for (int unsigned q = 0; q < QTY; q++) begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          partial_q8[q][g] <= (terms_q7[q][4*g] + terms_q7[q][4*g+1]) +
              (terms_q7[q][4*g+2] + terms_q7[q][4*g+3]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      for (int unsigned q = 0; q < QTY; q++) begin
        total_q9[q] <= (partial_q8[q][0] + partial_q8[q][1]) + (partial_q8[q][2] + partial_q8[q][3]);
      end
    end
  end

  // SIDE DATA ALONG STAGES 5 TO 9
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic signed [CELL_W-1:0] freq_cell;
    logic [SAMPLE_IDX_W-1:0] start;
    logic signed [5:0] shift;
    logic [5:0] energy_lead;
    logic [ENERGY_MANT_W-1:0] energy_mant;
    logic [ARRIVAL_W-1:0] guard_term;
  } side_t;

  side_t [PRE_STAGES:5] side_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      side_q[5] <= '{
          ctx: ctx_q4,
          freq_cell: cell_q4,
          start: start_q4,
          shift: shift_q4,
          energy_lead: energy_lead_q4,
          energy_mant: energy_mant_q4,
          guard_term: guard_term_q4
      };
    end
    for (int i = 6; i <= PRE_STAGES; i++) begin
      if (valid_q[i-1]) side_q[i] <= side_q[i-1];
    end
  end

  // CORDICS: SEGMENT SLOPE, TIMING RATIO, ROTATED SUM
  logic slope_valid;
  logic timing_valid;
  logic rotated_valid;
  logic [15:0] slope_angle;
  logic [15:0] timing_angle;
  logic [15:0] rotated_angle;
  logic [MAG_W-1:0] slope_magnitude;
  logic [MAG_W-1:0] timing_magnitude;
  logic [MAG_W-1:0] rotated_magnitude;

  jh_acq_cordic #(
      .IN_W(CORDIC_IN_W),
      .ITER(CORDIC_ITER)
  ) u_slope_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (valid_q[PRE_STAGES]),
      .in_x         (CORDIC_IN_W'(total_q9[0] >>> 16)),
      .in_y         (CORDIC_IN_W'(total_q9[1] >>> 16)),
      .out_valid    (slope_valid),
      .out_angle    (slope_angle),
      .out_magnitude(slope_magnitude)
  );

  jh_acq_cordic #(
      .IN_W(CORDIC_IN_W),
      .ITER(CORDIC_ITER)
  ) u_timing_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (valid_q[PRE_STAGES]),
      .in_x         (CORDIC_IN_W'(total_q9[3] >>> 12)),
      .in_y         (CORDIC_IN_W'(total_q9[2] >>> 12)),
      .out_valid    (timing_valid),
      .out_angle    (timing_angle),
      .out_magnitude(timing_magnitude)
  );

  jh_acq_cordic #(
      .IN_W(CORDIC_IN_W),
      .ITER(CORDIC_ITER)
  ) u_rotated_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (valid_q[PRE_STAGES]),
      .in_x         (CORDIC_IN_W'(total_q9[4] >>> 10)),
      .in_y         (CORDIC_IN_W'(total_q9[5] >>> 10)),
      .out_valid    (rotated_valid),
      .out_angle    (rotated_angle),
      .out_magnitude(rotated_magnitude)
  );

  // side data delayed like the CORDIC
  side_t [CORDIC_ITER:0] side_delay_q;
  logic  [CORDIC_ITER:0] side_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) side_valid_q <= '0;
    else side_valid_q <= {side_valid_q[CORDIC_ITER-1:0], valid_q[PRE_STAGES]};
  end

  always_ff @(posedge clk) begin
    if (valid_q[PRE_STAGES]) side_delay_q[0] <= side_q[PRE_STAGES];
    for (int unsigned i = 1; i <= CORDIC_STEPS; i++) begin
      if (side_valid_q[i-1]) side_delay_q[i] <= side_delay_q[i-1];
    end
  end

  side_t side_c;
  assign side_c = side_delay_q[CORDIC_ITER];

  jh_acq_post u_post (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (rotated_valid),
      .in_ctx           (side_c.ctx),
      .in_cell          (side_c.freq_cell),
      .in_start         (side_c.start),
      .in_shift         (side_c.shift),
      .in_energy_lead   (side_c.energy_lead),
      .in_energy_mant   (side_c.energy_mant),
      .in_guard_term    (side_c.guard_term),
      .in_slope_angle   (slope_angle),
      .in_timing_angle  (timing_angle),
      .in_rotated_angle (rotated_angle),
      .in_rotated_mag   (rotated_magnitude),
      .host_acq_gain_ref(host_acq_gain_ref),
      .acq_all_valid    (acq_all_valid),
      .acq_all_result   (acq_all_result)
  );


endmodule
