// Preamble segment sums of both sample phases under three frequency hypotheses.
module jh_sob_seg
  import jh_pkg::*;
  import jh_sob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PREAMBLE_LEN-1:0] host_sob_preamble,

    input logic      window_seg_valid,
    input sob_meta_t window_seg_meta,                   // one cycle after its samples
    input sob_x_t    window_seg_samples[WINDOW_LEN][2],

    output logic                                          seg_dft_valid,
    output sob_meta_t                                     seg_dft_meta,
    output sob_seg_t      [NUM_HYP-1:0][NUM_SEGMENTS-1:0] seg_dft_sums,   // h = -1, 0, +1
    output logic                                          seg_acq_valid,
    output logic          [  TAG_W-1:0]                   seg_acq_tag,
    output sob_hyp_sums_t                                 seg_acq_sums
);

  localparam int LATENCY = 5;
  localparam int ROUND_BIT = TW_FRAC - 1;

  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [PAIR_SUM_W-1:0] pair_sum_t;
  typedef logic signed [HYP_SUM_W-1:0] hyp_sum_t;

  // VALID AND STEP RECORD
  // The window's step record follows its samples by one cycle and joins here at stage 1.
  logic [LATENCY:1] valid_q;
  sob_meta_t meta_q[1:LATENCY];

  assign meta_q[1] = window_seg_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], window_seg_valid};
    end
  end

  for (genvar stage = 2; stage <= LATENCY; stage++) begin : g_meta
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // STAGE 1: PREAMBLE SIGNS
  // The mid-symbol weight is (c(j) - c(j+1)) / 2, and the last mid sample has no known successor.
  localparam int ONTIME = 0;
  localparam int MID = 1;

  y_t signed_q1[2][PREAMBLE_LEN][2];  // [on-time or mid][symbol][part]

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
          signed_q1[ONTIME][symbol][part] <= flip ? -ontime : ontime;
          signed_q1[MID][symbol][part] <= mid_zero ? y_t'(0) : (mid_flip ? -mid : mid);
        end
      end
    end
  end

  // STAGES 2 TO 4: SEGMENT SUMS
  // Both sample phases are summed under the three hypotheses, so the acquisition sums of the
  // winning hypothesis carry the same in-segment derotation as the DFT input. The twiddle
  // products of a pair of symbols are added in the stage that forms them.
  localparam int HALF = SEGMENT_LEN / 2;

  localparam int RE_COS = 0;
  localparam int RE_SIN = 1;
  localparam int IM_COS = 2;
  localparam int IM_SIN = 3;

  logic signed [SEG_W-1:0] plain_half_q2[2][NUM_SEGMENTS][2][2];  // [phase][segment][half][part]
  pair_sum_t pair_q2[2][NUM_SEGMENTS][HALF][4];  // [phase][segment][pair][twiddled term]
  logic signed [SEG_W-1:0] plain_q3[2][NUM_SEGMENTS][2];
  hyp_sum_t term_q3[2][NUM_SEGMENTS][2][4];  // [phase][segment][half][twiddled term]
  logic signed [SEG_W-1:0] plain_q4[2][NUM_SEGMENTS][2];
  hyp_sum_t hyp_q4[2][2][NUM_SEGMENTS][2];  // [phase][h > 0][segment][part]

  for (genvar phase = 0; phase < 2; phase++) begin : g_phase
    for (genvar segment = 0; segment < NUM_SEGMENTS; segment++) begin : g_segment
      for (genvar part = 0; part < 2; part++) begin : g_sum_part
        for (genvar half = 0; half < 2; half++) begin : g_half
          localparam int BASE = segment * SEGMENT_LEN + half * HALF;
          always_ff @(posedge clk) begin
            if (valid_q[1]) begin
              plain_half_q2[phase][segment][half][part] <=
                  SEG_W'(signed_q1[phase][BASE][part]) + SEG_W'(signed_q1[phase][BASE+1][part]) +
                  (SEG_W'(signed_q1[phase][BASE+2][part]) + SEG_W'(signed_q1[phase][BASE+3][part]));
            end
          end
        end

        always_ff @(posedge clk) begin
          if (valid_q[2]) begin
            plain_q3[phase][segment][part] <=
                plain_half_q2[phase][segment][0][part] + plain_half_q2[phase][segment][1][part];
          end
        end
      end

      // twiddled terms of two symbols, a c, a s, b c and b s
      for (genvar pair = 0; pair < HALF; pair++) begin : g_pair
        localparam int FIRST = segment * SEGMENT_LEN + 2 * pair;
        localparam pair_sum_t COS_FIRST = pair_sum_t'(twiddle_cos(2 * pair));
        localparam pair_sum_t COS_SECOND = pair_sum_t'(twiddle_cos(2 * pair + 1));
        localparam pair_sum_t SIN_FIRST = pair_sum_t'(twiddle_sin(2 * pair));
        localparam pair_sum_t SIN_SECOND = pair_sum_t'(twiddle_sin(2 * pair + 1));

        always_ff @(posedge clk) begin
          if (valid_q[1]) begin
            pair_q2[phase][segment][pair][RE_COS] <=
                pair_sum_t'(signed_q1[phase][FIRST][0]) * COS_FIRST +
                pair_sum_t'(signed_q1[phase][FIRST+1][0]) * COS_SECOND;
            pair_q2[phase][segment][pair][RE_SIN] <=
                pair_sum_t'(signed_q1[phase][FIRST][0]) * SIN_FIRST +
                pair_sum_t'(signed_q1[phase][FIRST+1][0]) * SIN_SECOND;
            pair_q2[phase][segment][pair][IM_COS] <=
                pair_sum_t'(signed_q1[phase][FIRST][1]) * COS_FIRST +
                pair_sum_t'(signed_q1[phase][FIRST+1][1]) * COS_SECOND;
            pair_q2[phase][segment][pair][IM_SIN] <=
                pair_sum_t'(signed_q1[phase][FIRST][1]) * SIN_FIRST +
                pair_sum_t'(signed_q1[phase][FIRST+1][1]) * SIN_SECOND;
          end
        end
      end

      // each twiddled term summed over half a segment
      for (genvar half = 0; half < 2; half++) begin : g_half_term
        for (genvar term = 0; term < 4; term++) begin : g_term
          always_ff @(posedge clk) begin
            if (valid_q[2]) begin
              term_q3[phase][segment][half][term] <=
                  hyp_sum_t'(pair_q2[phase][segment][2*half][term]) +
                  hyp_sum_t'(pair_q2[phase][segment][2*half+1][term]);
            end
          end
        end
      end

      // h = +1 multiplies by the conjugate twiddle, h = -1 by the twiddle
      always_ff @(posedge clk) begin
        if (valid_q[3]) begin
          hyp_q4[phase][1][segment][0] <= term_q3[phase][segment][0][RE_COS] +
              term_q3[phase][segment][1][RE_COS] + term_q3[phase][segment][0][IM_SIN] +
              term_q3[phase][segment][1][IM_SIN];
          hyp_q4[phase][1][segment][1] <= term_q3[phase][segment][0][IM_COS] +
              term_q3[phase][segment][1][IM_COS] - term_q3[phase][segment][0][RE_SIN] -
              term_q3[phase][segment][1][RE_SIN];
          hyp_q4[phase][0][segment][0] <= term_q3[phase][segment][0][RE_COS] +
              term_q3[phase][segment][1][RE_COS] - term_q3[phase][segment][0][IM_SIN] -
              term_q3[phase][segment][1][IM_SIN];
          hyp_q4[phase][0][segment][1] <= term_q3[phase][segment][0][IM_COS] +
              term_q3[phase][segment][1][IM_COS] + term_q3[phase][segment][0][RE_SIN] +
              term_q3[phase][segment][1][RE_SIN];
        end
      end

      for (genvar part = 0; part < 2; part++) begin : g_plain_carry
        always_ff @(posedge clk) begin
          if (valid_q[3]) begin
            plain_q4[phase][segment][part] <= plain_q3[phase][segment][part];
          end
        end
      end
    end
  end

  // STAGE 5: ROUNDING AND SEGMENT SIGN
  // Under h = +1 or -1 the segment start advances by half a turn per segment, so odd
  // segments change sign after rounding. Every output array is written by one process,
  // because its elements share one packed variable.
  sob_hyp_sums_t sums_q5;

  function automatic logic signed [SEG_W-1:0] round_hyp(hyp_sum_t sum, logic negate);
    logic signed [SEG_W-1:0] scaled;
    scaled = SEG_W'((sum + hyp_sum_t'(2 ** ROUND_BIT)) >>> TW_FRAC);
    return negate ? -scaled : scaled;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int phase = 0; phase < 2; phase++) begin
        for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
          for (int positive = 0; positive < 2; positive++) begin
            sums_q5[phase][2*positive][segment].re <= round_hyp(
                hyp_q4[phase][positive][segment][0], segment % 2 == 1
            );
            sums_q5[phase][2*positive][segment].im <= round_hyp(
                hyp_q4[phase][positive][segment][1], segment % 2 == 1
            );
          end
          sums_q5[phase][1][segment].re <= plain_q4[phase][segment][0];
          sums_q5[phase][1][segment].im <= plain_q4[phase][segment][1];
        end
      end
    end
  end

  assign seg_dft_sums  = sums_q5[ONTIME];
  assign seg_acq_sums  = sums_q5;
  assign seg_dft_valid = valid_q[5];
  assign seg_dft_meta  = meta_q[5];
  assign seg_acq_valid = valid_q[5];
  assign seg_acq_tag   = meta_q[5].tag;

endmodule
