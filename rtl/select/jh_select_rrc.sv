// Interpolating root-raised-cosine matched filter, one output per cycle.
module jh_select_rrc
  import jh_pkg::*;
  import jh_select_pkg::*;
  import jh_select_table_pkg::*;
#(
    parameter int PHASES = RRC_PHASES,
    parameter logic signed [PHASES-1:0][jh_select_pkg::RRC_TAPS-1:0][RRC_COEF_W-1:0] COEFS = RRC,
    parameter int POSITION_W = FRAC_W - 2,
    // the phase is position x PHASE_MUL >> PHASE_SHIFT
    parameter int PHASE_MUL = 171,
    parameter int PHASE_SHIFT = 9,
    parameter int IN_W = BIN_W,
    parameter int OUT_W = SEL_W,
    // sums of eight taken over two stages, one cycle more latency
    parameter bit SPLIT_SUMS = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                                          ctl_rrc_valid,
    input out_tag_t                                      ctl_rrc_tag,
    input logic     [                      POSITION_W-1:0] ctl_rrc_position,
    input logic     [2*IN_W*jh_select_pkg::RRC_TAPS-1:0] ctl_rrc_window,    // {im, re} per tap, tap 0 low

    output logic                 rrc_tracker_valid,
    output out_tag_t             rrc_tracker_tag,
    output logic     [2*OUT_W-1:0] rrc_tracker_sample  // {im, re}
);

  localparam int TAPS = jh_select_pkg::RRC_TAPS;
  localparam int PRODUCT_W = IN_W + RRC_COEF_W;
  localparam int SUM_W = PRODUCT_W + 5;
  localparam int FRAC_BITS = 16;
  localparam int TAP_PHASE_W = $clog2(PHASES);
  localparam int SCALED_W = POSITION_W + $clog2(PHASE_MUL + 1);
  localparam int LOW_W = RRC_COEF_W / 2;  // tap bits in the low partial product
  localparam int HIGH_W = RRC_COEF_W - LOW_W;
  localparam int LOW_PRODUCT_W = IN_W + LOW_W + 1;
  localparam int HIGH_PRODUCT_W = IN_W + HIGH_W;
  localparam int PAIRS = TAPS / 2;
  localparam int EIGHTS = TAPS / 8;

  typedef logic signed [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [HIGH_PRODUCT_W-1:0] high_product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [RRC_COEF_W-1:0] coef_t;
  typedef coef_t [TAPS-1:0] coef_row_t;

  typedef struct packed {
    logic signed [IN_W-1:0] im;
    logic signed [IN_W-1:0] re;
  } in_cplx_t;
  typedef in_cplx_t [TAPS-1:0] in_window_t;

  function automatic logic signed [OUT_W-1:0] saturate(sum_t value);
    logic signed [SUM_W-1:0] shifted;
    shifted = value >>> FRAC_BITS;
    if (shifted > sum_t'((2 ** (OUT_W - 1)) - 1)) begin
      return OUT_W'((2 ** (OUT_W - 1)) - 1);
    end else if (shifted < -sum_t'(2 ** (OUT_W - 1))) begin
      return OUT_W'(-(2 ** (OUT_W - 1)));
    end
    return OUT_W'(shifted);
  endfunction

  // PHASE AND TAPS
  // Select's phase is frac / 12, taken as (frac / 4) x 171 / 512, which is exact over 0 to 767.
  logic [SCALED_W-1:0] scaled;
  logic [TAP_PHASE_W-1:0] phase;
  logic valid_c2;
  out_tag_t tag_c2;
  coef_t [TAPS-1:0] coef_c2;
  in_cplx_t [TAPS-1:0] window_c2;

  assign scaled = SCALED_W'(ctl_rrc_position) * SCALED_W'(unsigned'(PHASE_MUL));
  assign phase  = TAP_PHASE_W'(scaled >> PHASE_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
    end else begin
      valid_c2 <= ctl_rrc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_rrc_valid) begin
      tag_c2    <= ctl_rrc_tag;
      coef_c2   <= coef_row_t'(COEFS[phase]);
      window_c2 <= in_window_t'(ctl_rrc_window);
    end
  end

  // PARTIAL PRODUCTS
  // Each tap t is split as high x 2^LOW_W + low, with the low part unsigned.
  function automatic low_product_t low_product(logic signed [IN_W-1:0] value,
                                               logic [LOW_W-1:0] low);
    return low_product_t'(value) * low_product_t'($signed({1'b0, low}));
  endfunction

  function automatic high_product_t high_product(logic signed [IN_W-1:0] value,
                                                 logic signed [HIGH_W-1:0] high);
    return high_product_t'(value) * high_product_t'(high);
  endfunction

  logic valid_c3;
  out_tag_t tag_c3;
  low_product_t [TAPS-1:0] low_re_c3;
  low_product_t [TAPS-1:0] low_im_c3;
  high_product_t [TAPS-1:0] high_re_c3;
  high_product_t [TAPS-1:0] high_im_c3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c3 <= 1'b0;
    end else begin
      valid_c3 <= valid_c2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c2) begin
      tag_c3 <= tag_c2;
      for (int i = 0; i < TAPS; i++) begin
        low_re_c3[i]  <= low_product(window_c2[i].re, $unsigned(coef_c2[i][LOW_W-1:0]));
        low_im_c3[i]  <= low_product(window_c2[i].im, $unsigned(coef_c2[i][LOW_W-1:0]));
        high_re_c3[i] <= high_product(window_c2[i].re, $signed(coef_c2[i][RRC_COEF_W-1:LOW_W]));
        high_im_c3[i] <= high_product(window_c2[i].im, $signed(coef_c2[i][RRC_COEF_W-1:LOW_W]));
      end
    end
  end

  // SUMS OF TWO
  // The high and low halves of a pair of taps are summed apart and joined in a second level.
  logic valid_c4;
  out_tag_t tag_c4;
  sum_t [PAIRS-1:0] pair_re_c4;
  sum_t [PAIRS-1:0] pair_im_c4;

  function automatic sum_t pair_sum(high_product_t high_a, high_product_t high_b,
                                    low_product_t low_a, low_product_t low_b);
    return ((SUM_W'(high_a) + SUM_W'(high_b)) <<< LOW_W) + (SUM_W'(low_a) + SUM_W'(low_b));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c4 <= 1'b0;
    end else begin
      valid_c4 <= valid_c3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c3) begin
      tag_c4 <= tag_c3;
      for (int i = 0; i < PAIRS; i++) begin
        pair_re_c4[i] <= pair_sum(
            high_re_c3[2*i], high_re_c3[2*i+1], low_re_c3[2*i], low_re_c3[2*i+1]
        );
        pair_im_c4[i] <= pair_sum(
            high_im_c3[2*i], high_im_c3[2*i+1], low_im_c3[2*i], low_im_c3[2*i+1]
        );
      end
    end
  end

  // SUMS OF EIGHT
  logic valid_c5;
  out_tag_t tag_c5;
  sum_t [EIGHTS-1:0] eight_re_c5;
  sum_t [EIGHTS-1:0] eight_im_c5;

  if (SPLIT_SUMS) begin : g_split
    logic valid_c4b;
    out_tag_t tag_c4b;
    sum_t [2*EIGHTS-1:0] four_re_c4b;
    sum_t [2*EIGHTS-1:0] four_im_c4b;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_c4b <= 1'b0;
        valid_c5  <= 1'b0;
      end else begin
        valid_c4b <= valid_c4;
        valid_c5  <= valid_c4b;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_c4) begin
        tag_c4b <= tag_c4;
        for (int i = 0; i < 2 * EIGHTS; i++) begin
          four_re_c4b[i] <= pair_re_c4[2*i] + pair_re_c4[2*i+1];
          four_im_c4b[i] <= pair_im_c4[2*i] + pair_im_c4[2*i+1];
        end
      end
      if (valid_c4b) begin
        tag_c5 <= tag_c4b;
        for (int i = 0; i < EIGHTS; i++) begin
          eight_re_c5[i] <= four_re_c4b[2*i] + four_re_c4b[2*i+1];
          eight_im_c5[i] <= four_im_c4b[2*i] + four_im_c4b[2*i+1];
        end
      end
    end
  end else begin : g_single
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_c5 <= 1'b0;
      end else begin
        valid_c5 <= valid_c4;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_c4) begin
        tag_c5 <= tag_c4;
        for (int i = 0; i < EIGHTS; i++) begin
          eight_re_c5[i] <= (pair_re_c4[4*i] + pair_re_c4[4*i+1])
              + (pair_re_c4[4*i+2] + pair_re_c4[4*i+3]);
          eight_im_c5[i] <= (pair_im_c4[4*i] + pair_im_c4[4*i+1])
              + (pair_im_c4[4*i+2] + pair_im_c4[4*i+3]);
        end
      end
    end
  end

  // TOTAL AND ROUNDING
  localparam sum_t Round = sum_t'(1) <<< (FRAC_BITS - 1);
  logic valid_c6;
  out_tag_t tag_c6;
  sum_t total_re_c6;
  sum_t total_im_c6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c6 <= 1'b0;
    end else begin
      valid_c6 <= valid_c5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c5) begin
      tag_c6      <= tag_c5;
      total_re_c6 <= (eight_re_c5[0] + eight_re_c5[1]) + (eight_re_c5[2] + eight_re_c5[3]) + Round;
      total_im_c6 <= (eight_im_c5[0] + eight_im_c5[1]) + (eight_im_c5[2] + eight_im_c5[3]) + Round;
    end
  end

  // SATURATION
  logic valid_c7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c7 <= 1'b0;
    end else begin
      valid_c7 <= valid_c6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c6) begin
      rrc_tracker_tag       <= tag_c6;
      rrc_tracker_sample <= {saturate(total_im_c6), saturate(total_re_c6)};
    end
  end

  assign rrc_tracker_valid = valid_c7;

endmodule
