// Per-burst hop removal: quarter-wave sine lookup and complex multiply.
module jh_select_nco
  import jh_pkg::*;
  import jh_select_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        ctl_nco_valid,
    input logic         [  SLOT_W-1:0] ctl_nco_slot,
    input logic         [OFFSET_W-1:0] ctl_nco_phase,
    input jh_bin_cplx_t                buffer_nco_sample,

    output logic                      nco_pipe_valid,
    output logic         [SLOT_W-1:0] nco_pipe_slot,
    output jh_bin_cplx_t              nco_pipe_sample
);

  localparam int INDEX_W = 10;
  localparam int PRODUCT_W = BIN_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int FRAC_BITS = 15;

  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic trig_t sine_of(logic [INDEX_W-1:0] index);
    logic [8:0] address;
    address = index[INDEX_W-2] ? 9'd256 - {1'b0, index[7:0]} : {1'b0, index[7:0]};
    return index[INDEX_W-1] ? -SINE[address] : SINE[address];
  endfunction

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

  // TABLE LOOKUP
  logic [INDEX_W:0] index_round;
  logic [INDEX_W-1:0] index;
  logic valid_c2;
  logic [SLOT_W-1:0] slot_c2;
  trig_t cos_c2;
  trig_t sin_c2;
  jh_bin_cplx_t sample_c2;

  assign index_round = ctl_nco_phase[OFFSET_W-1-:INDEX_W+1] + 1'b1;
  assign index = index_round[INDEX_W:1];

  always_ff @(posedge clk) begin
    if (ctl_nco_valid) begin
      slot_c2   <= ctl_nco_slot;
      cos_c2    <= sine_of(index + INDEX_W'(256));
      sin_c2    <= sine_of(index);
      sample_c2 <= buffer_nco_sample;
    end
  end

  // PRODUCTS
  logic valid_c3;
  logic [SLOT_W-1:0] slot_c3;
  product_t re_cos_c3;
  product_t im_sin_c3;
  product_t im_cos_c3;
  product_t re_sin_c3;

  always_ff @(posedge clk) begin
    if (valid_c2) begin
      slot_c3   <= slot_c2;
      re_cos_c3 <= sample_c2.re * cos_c2;
      im_sin_c3 <= sample_c2.im * sin_c2;
      im_cos_c3 <= sample_c2.im * cos_c2;
      re_sin_c3 <= sample_c2.re * sin_c2;
    end
  end

  // SUMS
  // The sample is multiplied by cos - j sin, which removes a positive offset.
  localparam sum_t Round = sum_t'(1) <<< (FRAC_BITS - 1);
  logic valid_c4;
  logic [SLOT_W-1:0] slot_c4;
  sum_t re_c4;
  sum_t im_c4;

  always_ff @(posedge clk) begin
    if (valid_c3) begin
      slot_c4 <= slot_c3;
      re_c4   <= SUM_W'(re_cos_c3) + SUM_W'(im_sin_c3) + Round;
      im_c4   <= SUM_W'(im_cos_c3) - SUM_W'(re_sin_c3) + Round;
    end
  end

  assign nco_pipe_valid     = valid_c4;
  assign nco_pipe_slot      = slot_c4;
  assign nco_pipe_sample.re = saturate(re_c4);
  assign nco_pipe_sample.im = saturate(im_c4);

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
