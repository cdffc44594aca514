// Twiddles and 4-point transforms across the lanes, then rounding and saturation of the bins.
module jh_chan_combine
  import jh_pkg::*;
  import jh_chan_coeffs_pkg::*;
#(
    parameter int IN_W = 23,
    parameter int FRAC = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                                          fft8_valid,
    input logic [   BIN_FRAME_W-1:0]                     fft8_frame,
    input logic [BINS_PER_CYCLE-1:0][7:0][1:0][IN_W-1:0] fft8_out,

    output logic                              combine_valid,
    output logic         [               2:0] combine_index,
    output logic         [   BIN_FRAME_W-1:0] combine_frame,
    output jh_bin_cplx_t [BINS_PER_CYCLE-1:0] combine_bins
);

  localparam int LANES = BINS_PER_CYCLE;
  localparam int RE = 0;
  localparam int IM = 1;
  localparam int PRODUCT_W = IN_W + TWIDDLE_W;
  localparam int TWIST_W = IN_W + 1;
  localparam int BIN_SUM_W = TWIST_W + 2;
  localparam logic signed [BIN_SUM_W-1:0] BIN_MAX = BIN_SUM_W'((1 << (BIN_W - 1)) - 1);
  localparam logic signed [BIN_SUM_W-1:0] BIN_MIN = -BIN_SUM_W'(1 << (BIN_W - 1));

  typedef struct packed {
    logic [2:0] index;
    logic [BIN_FRAME_W-1:0] frame;
  } combine_ctrl_t;

  // OUTPUT INDEX SEQUENCE
  // The 8-point outputs of a frame stay in place for 8 cycles and are read one index per cycle,
  // index 0 in the cycle they appear.
  logic [2:0] next_index_q;
  logic [BIN_FRAME_W-1:0] frame_q;
  logic select_valid;
  combine_ctrl_t select_ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q <= '0;
    end else if (fft8_valid) begin
      next_index_q <= 3'd1;
    end else if (next_index_q != '0) begin
      next_index_q <= next_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fft8_valid) begin
      frame_q <= fft8_frame;
    end
  end

  assign select_valid = fft8_valid || (next_index_q != '0);
  assign select_ctrl.index = fft8_valid ? 3'd0 : next_index_q;
  assign select_ctrl.frame = fft8_valid ? fft8_frame : frame_q;

  // CONTROL PIPELINE
  logic pick_valid_q;
  logic product_valid_q;
  logic twist_valid_q;
  logic bin_valid_q;
  combine_ctrl_t pick_ctrl_q;
  combine_ctrl_t product_ctrl_q;
  combine_ctrl_t twist_ctrl_q;
  combine_ctrl_t bin_ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      twist_valid_q <= 1'b0;
      bin_valid_q <= 1'b0;
      combine_valid <= 1'b0;
    end else begin
      pick_valid_q <= select_valid;
      product_valid_q <= pick_valid_q;
      twist_valid_q <= product_valid_q;
      bin_valid_q <= twist_valid_q;
      combine_valid <= bin_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      pick_ctrl_q.index <= select_ctrl.index;
      pick_ctrl_q.frame <= select_ctrl.frame;
    end
    if (pick_valid_q) begin
      product_ctrl_q.index <= pick_ctrl_q.index;
      product_ctrl_q.frame <= pick_ctrl_q.frame;
    end
    if (product_valid_q) begin
      twist_ctrl_q.index <= product_ctrl_q.index;
      twist_ctrl_q.frame <= product_ctrl_q.frame;
    end
    if (twist_valid_q) begin
      bin_ctrl_q.index <= twist_ctrl_q.index;
      bin_ctrl_q.frame <= twist_ctrl_q.frame;
    end
    if (bin_valid_q) begin
      combine_index <= bin_ctrl_q.index;
      combine_frame <= bin_ctrl_q.frame;
    end
  end

  // PICK ONE INDEX AND ITS TWIDDLES
  // Every product term reads its own copy of the value and the twiddle, so that each register bit
  // drives one pair of partial products. The attributes keep synthesis from joining the copies,
  // and from building the selection once for each of them.
  localparam int TERMS = 4;  // re re, im im, re im, im re
  localparam int TERM_VALUE[TERMS] = '{RE, IM, RE, IM};
  localparam int TERM_TWIDDLE[TERMS] = '{RE, IM, IM, RE};

  (* keep *) logic signed [IN_W-1:0] pick_value[LANES][2];
  (* keep *) logic signed [TWIDDLE_W-1:0] twiddle_value[1:LANES-1][2];
  logic signed [IN_W-1:0] pass_pick_q[2];
  (* keep *) logic signed [IN_W-1:0] pick_q[1:LANES-1][TERMS];
  (* keep *) logic signed [TWIDDLE_W-1:0] twiddle_q[1:LANES-1][TERMS];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        pick_value[lane][part] = $signed(fft8_out[lane][select_ctrl.index][part]);
      end
    end
    for (int lane = 1; lane < LANES; lane++) begin
      twiddle_value[lane][RE] = TWIDDLE_RE[lane][select_ctrl.index];
      twiddle_value[lane][IM] = TWIDDLE_IM[lane][select_ctrl.index];
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      pass_pick_q <= pick_value[0];
      for (int lane = 1; lane < LANES; lane++) begin
        for (int term = 0; term < TERMS; term++) begin
          pick_q[lane][term] <= pick_value[lane][TERM_VALUE[term]];
          twiddle_q[lane][term] <= twiddle_value[lane][TERM_TWIDDLE[term]];
        end
      end
    end
  end

  // TWIDDLE PARTIAL PRODUCTS
  // Each twiddle is split as high x 2^LOW_W + low, with the low part unsigned. Lane 0 always has a
  // unit twiddle and only passes through.
  localparam int LOW_W = TWIDDLE_W / 2;
  localparam int HIGH_W = TWIDDLE_W - LOW_W;
  localparam int LOW_PRODUCT_W = IN_W + LOW_W + 1;
  localparam int HIGH_PRODUCT_W = IN_W + HIGH_W;

  typedef logic signed [IN_W-1:0] value_t;
  typedef logic signed [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [HIGH_PRODUCT_W-1:0] high_product_t;
  typedef logic signed [PRODUCT_W:0] sum_t;

  function automatic low_product_t low_product(value_t value, logic [LOW_W-1:0] low);
    return low_product_t'(value) * low_product_t'($signed({1'b0, low}));
  endfunction

  function automatic high_product_t high_product(value_t value, logic signed [HIGH_W-1:0] high);
    return high_product_t'(value) * high_product_t'(high);
  endfunction

  logic signed [IN_W-1:0] pass_q[2];
  low_product_t low_q[LANES][TERMS];
  high_product_t high_q[LANES][TERMS];

  always_ff @(posedge clk) begin
    if (pick_valid_q) begin
      pass_q <= pass_pick_q;
      for (int lane = 1; lane < LANES; lane++) begin
        for (int term = 0; term < TERMS; term++) begin
          low_q[lane][term] <= low_product(
              pick_q[lane][term], $unsigned(twiddle_q[lane][term][LOW_W-1:0])
          );
          high_q[lane][term] <= high_product(
              pick_q[lane][term], $signed(twiddle_q[lane][term][TWIDDLE_W-1:LOW_W])
          );
        end
      end
    end
  end

  // TWIDDLE SUMS WITH ROUNDING
  // The high and low halves are summed apart and joined in a second adder level.
  localparam sum_t TWIDDLE_HALF = sum_t'(1) <<< (TWIDDLE_FRAC - 1);
  logic signed [TWIST_W-1:0] twist_q[LANES][2];
  sum_t twist_re[LANES];
  sum_t twist_im[LANES];

  always_comb begin
    twist_re[0] = '0;
    twist_im[0] = '0;
    for (int lane = 1; lane < LANES; lane++) begin
      twist_re[lane] = (((sum_t'(high_q[lane][0]) - sum_t'(high_q[lane][1])) <<< LOW_W)
          + (sum_t'(low_q[lane][0]) - sum_t'(low_q[lane][1]) + TWIDDLE_HALF)) >>> TWIDDLE_FRAC;
      twist_im[lane] = (((sum_t'(high_q[lane][2]) + sum_t'(high_q[lane][3])) <<< LOW_W)
          + (sum_t'(low_q[lane][2]) + sum_t'(low_q[lane][3]) + TWIDDLE_HALF)) >>> TWIDDLE_FRAC;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      twist_q[0][RE] <= TWIST_W'(pass_q[RE]);
      twist_q[0][IM] <= TWIST_W'(pass_q[IM]);
      for (int lane = 1; lane < LANES; lane++) begin
        twist_q[lane][RE] <= TWIST_W'(twist_re[lane]);
        twist_q[lane][IM] <= TWIST_W'(twist_im[lane]);
      end
    end
  end

  // 4-POINT TRANSFORM ACROSS THE LANES
  // Output k1 of index k0 is bin k0 + 8 k1.
  logic signed [BIN_SUM_W-1:0] bin_sum[LANES][2];
  logic signed [BIN_SUM_W-1:0] bin_q  [LANES][2];

  jh_chan_dft4 #(
      .IN_W (TWIST_W),
      .OUT_W(BIN_SUM_W)
  ) u_dft4 (
      .in_value (twist_q),
      .out_value(bin_sum)
  );

  always_ff @(posedge clk) begin
    if (twist_valid_q) begin
      bin_q <= bin_sum;
    end
  end

  // ROUND AND SATURATE
  logic signed [BIN_SUM_W-1:0] bin_round[LANES][2];
  logic signed [BIN_W-1:0] bin_sat[LANES][2];

  always_comb begin
    for (int k1 = 0; k1 < LANES; k1++) begin
      for (int part = 0; part < 2; part++) begin
        bin_round[k1][part] = (bin_q[k1][part] + (BIN_SUM_W'(1) <<< (FRAC - 1))) >>> FRAC;
        if (bin_round[k1][part] > BIN_MAX) begin
          bin_sat[k1][part] = BIN_W'(BIN_MAX);
        end else if (bin_round[k1][part] < BIN_MIN) begin
          bin_sat[k1][part] = BIN_W'(BIN_MIN);
        end else begin
          bin_sat[k1][part] = BIN_W'(bin_round[k1][part]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bin_valid_q) begin
      for (int k1 = 0; k1 < LANES; k1++) begin
        combine_bins[k1].re <= bin_sat[k1][RE];
        combine_bins[k1].im <= bin_sat[k1][IM];
      end
    end
  end

endmodule
