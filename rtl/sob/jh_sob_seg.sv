// Preamble segment sums under three frequency hypotheses, and the acquisition sums.
module jh_sob_seg
  import jh_pkg::*;
  import jh_sob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PREAMBLE_LEN-1:0] host_sob_preamble,

    input logic      window_seg_valid,
    input sob_meta_t window_seg_meta,
    input sob_x_t    window_seg_samples[WINDOW_LEN][2],

    output logic                                          seg_dft_valid,
    output sob_meta_t                                     seg_dft_meta,
    output sob_seg_t      [NUM_HYP-1:0][NUM_SEGMENTS-1:0] seg_dft_sums,   // h = -1, 0, +1
    output logic                                          seg_acq_valid,
    output logic          [  TAG_W-1:0]                   seg_acq_tag,
    output sob_acq_pair_t                                 seg_acq_sums
);

  localparam int LATENCY = 6;
  localparam int ROUND_BIT = TW_FRAC - 1;
  localparam int ROT_SUM_W = SEG_W + 1;
  localparam int ROT_PROD_W = ROT_SUM_W + ROT_W;

  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [HYP_SUM_W-1:0] hyp_sum_t;

  // VALID AND STEP RECORD
  logic [LATENCY:1] valid_q;
  sob_meta_t meta_q[LATENCY+1];

  assign meta_q[0] = window_seg_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], window_seg_valid};
    end
  end

  for (genvar stage = 1; stage <= LATENCY; stage++) begin : g_meta
    logic enable;
    if (stage == 1) begin : g_first
      assign enable = window_seg_valid;
    end else begin : g_later
      assign enable = valid_q[stage-1];
    end
    always_ff @(posedge clk) begin
      if (enable) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // STAGE 1: PREAMBLE SIGNS
  // The mid-symbol weight is (c(j) - c(j+1)) / 2, and the last mid sample has no known successor.
  y_t ontime_q1[PREAMBLE_LEN][2];
  y_t mid_q1[PREAMBLE_LEN][2];

  for (genvar symbol = 0; symbol < PREAMBLE_LEN; symbol++) begin : g_sign
    logic flip;
    logic mid_zero;
    logic mid_flip;

    assign flip = host_sob_preamble[symbol];
    if (symbol == PREAMBLE_LEN - 1) begin : g_tail
      assign mid_zero = 1'b1;
      assign mid_flip = 1'b0;
    end else begin : g_body
      assign mid_zero = host_sob_preamble[symbol] == host_sob_preamble[symbol+1];
      assign mid_flip = host_sob_preamble[symbol];
    end

    for (genvar part = 0; part < 2; part++) begin : g_part
      y_t ontime;
      y_t mid;
      assign ontime = y_t'(window_seg_samples[2*symbol][part]);
      assign mid = y_t'(window_seg_samples[2*symbol+1][part]);

      always_ff @(posedge clk) begin
        if (window_seg_valid) begin
          ontime_q1[symbol][part] <= flip ? -ontime : ontime;
          mid_q1[symbol][part] <= mid_zero ? y_t'(0) : (mid_flip ? -mid : mid);
        end
      end
    end
  end

  // STAGES 2 TO 4: SEGMENT SUMS
  localparam int HALF = SEGMENT_LEN / 2;

  logic signed [SEG_W-1:0] plain_half_q2[NUM_SEGMENTS][2][2];  // [segment][half][part]
  logic signed [SEG_W-1:0] mid_half_q2[NUM_SEGMENTS][2][2];
  prod_t products_q2[PREAMBLE_LEN][4];  // a c, b s, b c, a s
  logic signed [SEG_W-1:0] plain_q3[NUM_SEGMENTS][2];
  logic signed [SEG_W-1:0] mid_q3[NUM_SEGMENTS][2];
  hyp_sum_t hyp_pair_q3[2][NUM_SEGMENTS][HALF][2];  // [h > 0][segment][pair][part]
  logic signed [SEG_W-1:0] plain_q4[NUM_SEGMENTS][2];
  logic signed [ROT_SUM_W-1:0] rotate_q4[2][NUM_SEGMENTS][2];  // [mid][segment][re + im, im - re]
  hyp_sum_t hyp_q4[2][NUM_SEGMENTS][2];

  for (genvar segment = 0; segment < NUM_SEGMENTS; segment++) begin : g_segment
    for (genvar part = 0; part < 2; part++) begin : g_sum_part
      for (genvar half = 0; half < 2; half++) begin : g_half
        localparam int BASE = segment * SEGMENT_LEN + half * HALF;
        always_ff @(posedge clk) begin
          if (valid_q[1]) begin
            plain_half_q2[segment][half][part] <=
                SEG_W'(ontime_q1[BASE][part]) + SEG_W'(ontime_q1[BASE+1][part]) +
                (SEG_W'(ontime_q1[BASE+2][part]) + SEG_W'(ontime_q1[BASE+3][part]));
            mid_half_q2[segment][half][part] <=
                SEG_W'(mid_q1[BASE][part]) + SEG_W'(mid_q1[BASE+1][part]) +
                (SEG_W'(mid_q1[BASE+2][part]) + SEG_W'(mid_q1[BASE+3][part]));
          end
        end
      end

      always_ff @(posedge clk) begin
        if (valid_q[2]) begin
          plain_q3[segment][part] <= plain_half_q2[segment][0][part] + plain_half_q2[segment][1][part];
          mid_q3[segment][part] <= mid_half_q2[segment][0][part] + mid_half_q2[segment][1][part];
        end
      end

      always_ff @(posedge clk) begin
        if (valid_q[3]) begin
          plain_q4[segment][part] <= plain_q3[segment][part];
        end
      end
    end

    // acquisition sums are rotated by (1 - j) / sqrt(2) to remove the diagonal
    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        rotate_q4[0][segment][0] <= ROT_SUM_W'(plain_q3[segment][0]) + ROT_SUM_W'(plain_q3[segment][1]);
        rotate_q4[0][segment][1] <= ROT_SUM_W'(plain_q3[segment][1]) - ROT_SUM_W'(plain_q3[segment][0]);
        rotate_q4[1][segment][0] <= ROT_SUM_W'(mid_q3[segment][0]) + ROT_SUM_W'(mid_q3[segment][1]);
        rotate_q4[1][segment][1] <= ROT_SUM_W'(mid_q3[segment][1]) - ROT_SUM_W'(mid_q3[segment][0]);
      end
    end

    // twiddled terms of the two offset hypotheses
    for (genvar offset = 0; offset < SEGMENT_LEN; offset++) begin : g_term
      localparam int SYMBOL = segment * SEGMENT_LEN + offset;
      localparam logic signed [TW_W-1:0] COS = twiddle_cos(offset);
      localparam logic signed [TW_W-1:0] SIN = twiddle_sin(offset);
      always_ff @(posedge clk) begin
        if (valid_q[1]) begin
          products_q2[SYMBOL][0] <= ontime_q1[SYMBOL][0] * COS;
          products_q2[SYMBOL][1] <= ontime_q1[SYMBOL][1] * SIN;
          products_q2[SYMBOL][2] <= ontime_q1[SYMBOL][1] * COS;
          products_q2[SYMBOL][3] <= ontime_q1[SYMBOL][0] * SIN;
        end
      end
    end

    for (genvar pair = 0; pair < HALF; pair++) begin : g_pair
      localparam int FIRST = segment * SEGMENT_LEN + 2 * pair;
      always_ff @(posedge clk) begin
        if (valid_q[2]) begin
          // h = +1 multiplies by the conjugate twiddle, h = -1 by the twiddle
          hyp_pair_q3[1][segment][pair][0] <=
              HYP_SUM_W'(products_q2[FIRST][0]) + HYP_SUM_W'(products_q2[FIRST][1]) +
              (HYP_SUM_W'(products_q2[FIRST+1][0]) + HYP_SUM_W'(products_q2[FIRST+1][1]));
          hyp_pair_q3[1][segment][pair][1] <=
              HYP_SUM_W'(products_q2[FIRST][2]) - HYP_SUM_W'(products_q2[FIRST][3]) +
              (HYP_SUM_W'(products_q2[FIRST+1][2]) - HYP_SUM_W'(products_q2[FIRST+1][3]));
          hyp_pair_q3[0][segment][pair][0] <=
              HYP_SUM_W'(products_q2[FIRST][0]) - HYP_SUM_W'(products_q2[FIRST][1]) +
              (HYP_SUM_W'(products_q2[FIRST+1][0]) - HYP_SUM_W'(products_q2[FIRST+1][1]));
          hyp_pair_q3[0][segment][pair][1] <=
              HYP_SUM_W'(products_q2[FIRST][2]) + HYP_SUM_W'(products_q2[FIRST][3]) +
              (HYP_SUM_W'(products_q2[FIRST+1][2]) + HYP_SUM_W'(products_q2[FIRST+1][3]));
        end
      end
    end

    for (genvar positive = 0; positive < 2; positive++) begin : g_hyp
      for (genvar part = 0; part < 2; part++) begin : g_hyp_part
        always_ff @(posedge clk) begin
          if (valid_q[3]) begin
            hyp_q4[positive][segment][part] <=
                hyp_pair_q3[positive][segment][0][part] + hyp_pair_q3[positive][segment][1][part] +
                (hyp_pair_q3[positive][segment][2][part] + hyp_pair_q3[positive][segment][3][part]);
          end
        end
      end
    end
  end

  // STAGE 5: ROUNDING AND SEGMENT SIGN
  // Under h = +1 or -1 the segment start advances by half a turn per segment, so odd
  // segments change sign after rounding. Every output array is written by one process,
  // because its elements share one packed variable.
  logic signed [ROT_PROD_W-1:0] rotate_product_q5[2][NUM_SEGMENTS][2];
  sob_seg_t [NUM_HYP-1:0][NUM_SEGMENTS-1:0] sums_q5;

  function automatic logic signed [SEG_W-1:0] round_hyp(hyp_sum_t sum, logic negate);
    logic signed [SEG_W-1:0] scaled;
    scaled = SEG_W'((sum + hyp_sum_t'(2 ** ROUND_BIT)) >>> TW_FRAC);
    return negate ? -scaled : scaled;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
        for (int positive = 0; positive < 2; positive++) begin
          sums_q5[2*positive][segment].re <= round_hyp(
              hyp_q4[positive][segment][0], segment % 2 == 1
          );
          sums_q5[2*positive][segment].im <= round_hyp(
              hyp_q4[positive][segment][1], segment % 2 == 1
          );
        end
        sums_q5[1][segment].re <= plain_q4[segment][0];
        sums_q5[1][segment].im <= plain_q4[segment][1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
        for (int part = 0; part < 2; part++) begin
          rotate_product_q5[0][segment][part] <= rotate_q4[0][segment][part] * ROT_W'(ROT_CONST);
          rotate_product_q5[1][segment][part] <= rotate_q4[1][segment][part] * ROT_W'(ROT_CONST);
        end
      end
    end
  end

  assign seg_dft_sums = sums_q5;

  // STAGE 6: ACQUISITION SUMS
  localparam logic signed [ROT_PROD_W-1:0] ROT_HALF = ROT_PROD_W'(1) <<< (ROT_FRAC - 1);

  sob_acq_pair_t acq_q6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
        acq_q6.seg_on[segment].re <=
            ACQ_SUM_W'((rotate_product_q5[0][segment][0] + ROT_HALF) >>> ROT_FRAC);
        acq_q6.seg_on[segment].im <=
            ACQ_SUM_W'((rotate_product_q5[0][segment][1] + ROT_HALF) >>> ROT_FRAC);
        acq_q6.seg_mid[segment].re <=
            ACQ_SUM_W'((rotate_product_q5[1][segment][0] + ROT_HALF) >>> ROT_FRAC);
        acq_q6.seg_mid[segment].im <=
            ACQ_SUM_W'((rotate_product_q5[1][segment][1] + ROT_HALF) >>> ROT_FRAC);
      end
    end
  end

  assign seg_acq_sums  = acq_q6;

  assign seg_dft_valid = valid_q[5];
  assign seg_dft_meta  = meta_q[5];
  assign seg_acq_valid = valid_q[6];
  assign seg_acq_tag   = meta_q[6].tag;

endmodule
