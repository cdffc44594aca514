// One 15-tap half-band decimator stage, evaluated on a context window.
module jh_select_halfband
  import jh_pkg::*;
  import jh_select_table_pkg::*;
  import jh_select_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       ctl_halfband_valid,
    input logic         [ SLOT_W-1:0] ctl_halfband_slot,
    input jh_bin_cplx_t [HB_TAPS-1:0] ctl_halfband_window,

    output logic                      halfband_pipe_valid,
    output logic         [SLOT_W-1:0] halfband_pipe_slot,
    output jh_bin_cplx_t              halfband_pipe_sample
);

  localparam int CENTRE = HB_TAPS / 2;
  localparam int PAIRS = 4;
  localparam int PAIR_W = BIN_W + 1;
  localparam int PRODUCT_W = PAIR_W + HB_COEF_W;
  localparam int SUM_W = PRODUCT_W + 3;
  localparam int FRAC_BITS = 16;

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [HB_COEF_W-1:0] coef_t;

  // A select of the packed table is unsigned, so the taps go through a typed copy.
  coef_t [PAIRS-1:0] coef;

  assign coef = HALFBAND;

  function automatic logic signed [BIN_W-1:0] saturate(sum_t value);
    logic signed [SUM_W-FRAC_BITS-1:0] shifted;
    shifted = SUM_W'(value) >>> FRAC_BITS;
    if (shifted > (2 ** (BIN_W - 1)) - 1) begin
      return BIN_W'((2 ** (BIN_W - 1)) - 1);
    end else if (shifted < -(2 ** (BIN_W - 1))) begin
      return BIN_W'(-(2 ** (BIN_W - 1)));
    end
    return BIN_W'(shifted);
  endfunction

  // SYMMETRIC PAIRS
  logic valid_c2;
  logic [SLOT_W-1:0] slot_c2;
  pair_t [PAIRS-1:0] pair_re_c2;
  pair_t [PAIRS-1:0] pair_im_c2;
  jh_bin_cplx_t centre_c2;

  always_ff @(posedge clk) begin
    if (ctl_halfband_valid) begin
      slot_c2   <= ctl_halfband_slot;
      centre_c2 <= ctl_halfband_window[CENTRE];
      for (int k = 0; k < PAIRS; k++) begin
        pair_re_c2[k] <= PAIR_W'(ctl_halfband_window[CENTRE-2*k-1].re)
            + PAIR_W'(ctl_halfband_window[CENTRE+2*k+1].re);
        pair_im_c2[k] <= PAIR_W'(ctl_halfband_window[CENTRE-2*k-1].im)
            + PAIR_W'(ctl_halfband_window[CENTRE+2*k+1].im);
      end
    end
  end

  // PRODUCTS
  logic valid_c3;
  logic [SLOT_W-1:0] slot_c3;
  product_t [PAIRS-1:0] product_re_c3;
  product_t [PAIRS-1:0] product_im_c3;
  jh_bin_cplx_t centre_c3;

  always_ff @(posedge clk) begin
    if (valid_c2) begin
      slot_c3   <= slot_c2;
      centre_c3 <= centre_c2;
      for (int k = 0; k < PAIRS; k++) begin
        product_re_c3[k] <= pair_re_c2[k] * coef[k];
        product_im_c3[k] <= pair_im_c2[k] * coef[k];
      end
    end
  end

  // PARTIAL SUMS
  // The centre tap is a half, so it enters as a shift with the rounding constant.
  localparam sum_t Round = sum_t'(1) <<< (FRAC_BITS - 1);
  logic valid_c4;
  logic [SLOT_W-1:0] slot_c4;
  sum_t [2:0] partial_re_c4;
  sum_t [2:0] partial_im_c4;

  always_ff @(posedge clk) begin
    if (valid_c3) begin
      slot_c4 <= slot_c3;
      partial_re_c4[0] <= SUM_W'(product_re_c3[0]) + SUM_W'(product_re_c3[1]);
      partial_re_c4[1] <= SUM_W'(product_re_c3[2]) + SUM_W'(product_re_c3[3]);
      partial_re_c4[2] <= (SUM_W'(centre_c3.re) <<< (FRAC_BITS - 1)) + Round;
      partial_im_c4[0] <= SUM_W'(product_im_c3[0]) + SUM_W'(product_im_c3[1]);
      partial_im_c4[1] <= SUM_W'(product_im_c3[2]) + SUM_W'(product_im_c3[3]);
      partial_im_c4[2] <= (SUM_W'(centre_c3.im) <<< (FRAC_BITS - 1)) + Round;
    end
  end

  // TOTAL
  logic valid_c5;
  logic [SLOT_W-1:0] slot_c5;
  sum_t total_re_c5;
  sum_t total_im_c5;

  always_ff @(posedge clk) begin
    if (valid_c4) begin
      slot_c5     <= slot_c4;
      total_re_c5 <= partial_re_c4[0] + partial_re_c4[1] + partial_re_c4[2];
      total_im_c5 <= partial_im_c4[0] + partial_im_c4[1] + partial_im_c4[2];
    end
  end

  assign halfband_pipe_valid     = valid_c5;
  assign halfband_pipe_slot      = slot_c5;
  assign halfband_pipe_sample.re = saturate(total_re_c5);
  assign halfband_pipe_sample.im = saturate(total_im_c5);

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
      valid_c3 <= 1'b0;
      valid_c4 <= 1'b0;
      valid_c5 <= 1'b0;
    end else begin
      valid_c2 <= ctl_halfband_valid;
      valid_c3 <= valid_c2;
      valid_c4 <= valid_c3;
      valid_c5 <= valid_c4;
    end
  end

endmodule
