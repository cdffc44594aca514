// Interpolating root-raised-cosine matched filter, one output per cycle.
module jh_select_rrc
  import jh_pkg::*;
  import jh_select_pkg::*;
  import jh_select_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                       ctl_rrc_valid,
    input out_tag_t                                   ctl_rrc_tag,
    input logic         [                 FRAC_W-1:0] ctl_rrc_frac,
    input jh_bin_cplx_t [jh_select_pkg::RRC_TAPS-1:0] ctl_rrc_window,

    output logic         rrc_tracker_valid,
    output out_tag_t     rrc_tracker_tag,
    output jh_sel_cplx_t rrc_tracker_sample
);

  localparam int TAPS = jh_select_pkg::RRC_TAPS;
  localparam int PRODUCT_W = BIN_W + RRC_COEF_W;
  localparam int SUM_W = PRODUCT_W + 5;
  localparam int FRAC_BITS = 16;
  localparam int PHASE_W = 6;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [RRC_COEF_W-1:0] coef_t;

  function automatic logic signed [SEL_W-1:0] saturate(sum_t value);
    logic signed [SUM_W-1:0] shifted;
    shifted = value >>> FRAC_BITS;
    if (shifted > sum_t'((2 ** (SEL_W - 1)) - 1)) begin
      return SEL_W'((2 ** (SEL_W - 1)) - 1);
    end else if (shifted < -sum_t'(2 ** (SEL_W - 1))) begin
      return SEL_W'(-(2 ** (SEL_W - 1)));
    end
    return SEL_W'(shifted);
  endfunction

  // PHASE AND TAPS
  // The phase is frac / 12, taken as (frac / 4) x 171 / 512, which is exact over 0 to 767.
  logic [FRAC_W-3:0] quarter;
  logic [FRAC_W+5:0] scaled;
  logic [PHASE_W-1:0] phase;
  logic valid_c2;
  out_tag_t tag_c2;
  coef_t [TAPS-1:0] coef_c2;
  jh_bin_cplx_t [TAPS-1:0] window_c2;

  assign quarter = ctl_rrc_frac[FRAC_W-1:2];
  assign scaled  = quarter * 8'd171;
  assign phase   = scaled[PHASE_W+8:9];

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
      coef_c2   <= RRC[phase];
      window_c2 <= ctl_rrc_window;
    end
  end

  // PRODUCTS
  logic valid_c3;
  out_tag_t tag_c3;
  product_t [TAPS-1:0] product_re_c3;
  product_t [TAPS-1:0] product_im_c3;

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
        product_re_c3[i] <= window_c2[i].re * coef_c2[i];
        product_im_c3[i] <= window_c2[i].im * coef_c2[i];
      end
    end
  end

  // SUMS OF FOUR
  logic valid_c4;
  out_tag_t tag_c4;
  sum_t [TAPS/4-1:0] quad_re_c4;
  sum_t [TAPS/4-1:0] quad_im_c4;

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
      for (int i = 0; i < TAPS / 4; i++) begin
        quad_re_c4[i] <= (SUM_W'(product_re_c3[4*i]) + SUM_W'(product_re_c3[4*i+1]))
            + (SUM_W'(product_re_c3[4*i+2]) + SUM_W'(product_re_c3[4*i+3]));
        quad_im_c4[i] <= (SUM_W'(product_im_c3[4*i]) + SUM_W'(product_im_c3[4*i+1]))
            + (SUM_W'(product_im_c3[4*i+2]) + SUM_W'(product_im_c3[4*i+3]));
      end
    end
  end

  // SUMS OF SIXTEEN
  logic valid_c5;
  out_tag_t tag_c5;
  sum_t [1:0] half_re_c5;
  sum_t [1:0] half_im_c5;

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
      for (int i = 0; i < 2; i++) begin
        half_re_c5[i] <= (quad_re_c4[4*i] + quad_re_c4[4*i+1])
            + (quad_re_c4[4*i+2] + quad_re_c4[4*i+3]);
        half_im_c5[i] <= (quad_im_c4[4*i] + quad_im_c4[4*i+1])
            + (quad_im_c4[4*i+2] + quad_im_c4[4*i+3]);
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
      total_re_c6 <= half_re_c5[0] + half_re_c5[1] + Round;
      total_im_c6 <= half_im_c5[0] + half_im_c5[1] + Round;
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
      rrc_tracker_sample.re <= saturate(total_re_c6);
      rrc_tracker_sample.im <= saturate(total_im_c6);
    end
  end

  assign rrc_tracker_valid = valid_c7;

endmodule
