// Per-burst hop removal: quarter-wave sine lookup and complex multiply.
module jh_select_nco
  import jh_pkg::*;
  import jh_select_table_pkg::*;
#(
    parameter int INDEX_W = 10,
    parameter int OUT_FRAC = 0  // fraction bits kept below the input LSB
) (
    input logic clk,
    input logic rst_n,

    input logic                      ctl_nco_valid,
    input logic         [SLOT_W-1:0] ctl_nco_slot,
    input logic         [ INDEX_W:0] ctl_nco_phase,
    input jh_bin_cplx_t              buffer_nco_sample,

    output logic                      nco_pipe_valid,
    output logic         [SLOT_W-1:0] nco_pipe_slot,
    output logic         [2*(BIN_W+OUT_FRAC)-1:0] nco_pipe_sample  // {im, re}
);

  localparam int PRODUCT_W = BIN_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int FRAC_BITS = 15 - OUT_FRAC;
  localparam int OUT_W = BIN_W + OUT_FRAC;
  localparam int LOW_W = 9;  // table word bits in the low partial product
  localparam int HIGH_W = TRIG_W - LOW_W;
  localparam int LOW_PRODUCT_W = BIN_W + LOW_W + 1;
  localparam int HIGH_PRODUCT_W = BIN_W + HIGH_W;

  localparam logic [INDEX_W-1:0] QuarterTurn = INDEX_W'(256);

  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [HIGH_PRODUCT_W-1:0] high_product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic trig_t sine_of(logic [INDEX_W-1:0] angle);
    logic [8:0] address;
    address = angle[INDEX_W-2] ? 9'd256 - {1'b0, angle[7:0]} : {1'b0, angle[7:0]};
    return angle[INDEX_W-1] ? -$signed(SINE[address]) : $signed(SINE[address]);
  endfunction

  function automatic logic signed [OUT_W-1:0] saturate(sum_t value);
    sum_t shifted;
    shifted = value >>> FRAC_BITS;
    if (shifted > sum_t'((2 ** (OUT_W - 1)) - 1)) begin
      return OUT_W'((2 ** (OUT_W - 1)) - 1);
    end else if (shifted < -sum_t'(2 ** (OUT_W - 1))) begin
      return OUT_W'(-(2 ** (OUT_W - 1)));
    end
    return OUT_W'(shifted);
  endfunction

  // TABLE LOOKUP
  // Each product reads its own copy of the table word, which halves the load on every bit. The
  // attributes stop synthesis from joining the equal registers, and from building the table twice.
  logic [INDEX_W-1:0] index;
  (* keep *) trig_t cos_word;
  (* keep *) trig_t sin_word;
  logic valid_c2;
  logic [SLOT_W-1:0] slot_c2;
  (* keep *) trig_t cos_re_c2;
  (* keep *) trig_t cos_im_c2;
  (* keep *) trig_t sin_re_c2;
  (* keep *) trig_t sin_im_c2;
  jh_bin_cplx_t sample_c2;

  // Round to the nearest of the 1024 table phases.
  assign index = ctl_nco_phase[INDEX_W:1] + INDEX_W'(ctl_nco_phase[0]);
  assign cos_word = sine_of(index + QuarterTurn);
  assign sin_word = sine_of(index);

  always_ff @(posedge clk) begin
    if (ctl_nco_valid) begin
      slot_c2   <= ctl_nco_slot;
      cos_re_c2 <= cos_word;
      cos_im_c2 <= cos_word;
      sin_re_c2 <= sin_word;
      sin_im_c2 <= sin_word;
      sample_c2 <= buffer_nco_sample;
    end
  end

  // PARTIAL PRODUCTS
  // A table word w is split as high x 2^LOW_W + low, with the low part unsigned.
  function automatic low_product_t low_product(logic signed [BIN_W-1:0] value,
                                               logic [LOW_W-1:0] low);
    return low_product_t'(value) * low_product_t'($signed({1'b0, low}));
  endfunction

  function automatic high_product_t high_product(logic signed [BIN_W-1:0] value,
                                                 logic signed [HIGH_W-1:0] high);
    return high_product_t'(value) * high_product_t'(high);
  endfunction

  logic valid_c3;
  logic [SLOT_W-1:0] slot_c3;
  low_product_t [3:0] low_c3;  // re cos, im sin, im cos, re sin
  high_product_t [3:0] high_c3;

  always_ff @(posedge clk) begin
    if (valid_c2) begin
      slot_c3    <= slot_c2;
      low_c3[0]  <= low_product(sample_c2.re, $unsigned(cos_re_c2[LOW_W-1:0]));
      low_c3[1]  <= low_product(sample_c2.im, $unsigned(sin_im_c2[LOW_W-1:0]));
      low_c3[2]  <= low_product(sample_c2.im, $unsigned(cos_im_c2[LOW_W-1:0]));
      low_c3[3]  <= low_product(sample_c2.re, $unsigned(sin_re_c2[LOW_W-1:0]));
      high_c3[0] <= high_product(sample_c2.re, $signed(cos_re_c2[TRIG_W-1:LOW_W]));
      high_c3[1] <= high_product(sample_c2.im, $signed(sin_im_c2[TRIG_W-1:LOW_W]));
      high_c3[2] <= high_product(sample_c2.im, $signed(cos_im_c2[TRIG_W-1:LOW_W]));
      high_c3[3] <= high_product(sample_c2.re, $signed(sin_re_c2[TRIG_W-1:LOW_W]));
    end
  end

  // SUMS
  // The sample is multiplied by cos - j sin, which removes a positive offset. The high and low
  // halves are summed apart and joined in a second adder level.
  localparam sum_t Round = sum_t'(1) <<< (FRAC_BITS - 1);
  logic valid_c4;
  logic [SLOT_W-1:0] slot_c4;
  sum_t high_re;
  sum_t high_im;
  sum_t low_re;
  sum_t low_im;
  sum_t re_c4;
  sum_t im_c4;

  assign high_re = SUM_W'(high_c3[0]) + SUM_W'(high_c3[1]);
  assign high_im = SUM_W'(high_c3[2]) - SUM_W'(high_c3[3]);
  assign low_re  = SUM_W'(low_c3[0]) + SUM_W'(low_c3[1]) + Round;
  assign low_im  = SUM_W'(low_c3[2]) - SUM_W'(low_c3[3]) + Round;

  always_ff @(posedge clk) begin
    if (valid_c3) begin
      slot_c4 <= slot_c3;
      re_c4   <= (high_re <<< LOW_W) + low_re;
      im_c4   <= (high_im <<< LOW_W) + low_im;
    end
  end

  assign nco_pipe_valid     = valid_c4;
  assign nco_pipe_slot      = slot_c4;
  assign nco_pipe_sample = {saturate(im_c4), saturate(re_c4)};

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
      valid_c3 <= 1'b0;
      valid_c4 <= 1'b0;
    end else begin
      valid_c2 <= ctl_nco_valid;
      valid_c3 <= valid_c2;
      valid_c4 <= valid_c3;
    end
  end

endmodule
