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
  logic signed [IN_W-1:0] pick_q[LANES][2];
  logic signed [TWIDDLE_W-1:0] twiddle_q[LANES][2];

  always_ff @(posedge clk) begin
    if (select_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          pick_q[lane][part] <= $signed(fft8_out[lane][select_ctrl.index][part]);
        end
        twiddle_q[lane][RE] <= TWIDDLE_RE[lane][select_ctrl.index];
        twiddle_q[lane][IM] <= TWIDDLE_IM[lane][select_ctrl.index];
      end
    end
  end

  // TWIDDLE PRODUCTS
  // Lane 0 always has a unit twiddle and only passes through.
  logic signed [IN_W-1:0] pass_q[2];
  logic signed [PRODUCT_W-1:0] product_q[LANES][4];  // re re, im im, re im, im re

  always_ff @(posedge clk) begin
    if (pick_valid_q) begin
      pass_q <= pick_q[0];
      for (int lane = 1; lane < LANES; lane++) begin
        product_q[lane][0] <= PRODUCT_W'(pick_q[lane][RE]) * PRODUCT_W'(twiddle_q[lane][RE]);
        product_q[lane][1] <= PRODUCT_W'(pick_q[lane][IM]) * PRODUCT_W'(twiddle_q[lane][IM]);
        product_q[lane][2] <= PRODUCT_W'(pick_q[lane][RE]) * PRODUCT_W'(twiddle_q[lane][IM]);
        product_q[lane][3] <= PRODUCT_W'(pick_q[lane][IM]) * PRODUCT_W'(twiddle_q[lane][RE]);
      end
    end
  end

  // TWIDDLE SUMS WITH ROUNDING
  localparam logic signed [PRODUCT_W:0] TWIDDLE_HALF = (PRODUCT_W + 1)'(1) <<< (TWIDDLE_FRAC - 1);
  logic signed [TWIST_W-1:0] twist_q [LANES] [2];
  logic signed [PRODUCT_W:0] twist_re[LANES];
  logic signed [PRODUCT_W:0] twist_im[LANES];

  always_comb begin
    twist_re[0] = '0;
    twist_im[0] = '0;
    for (int lane = 1; lane < LANES; lane++) begin
      twist_re[lane] = ((PRODUCT_W + 1)'(product_q[lane][0]) - (PRODUCT_W + 1)'(product_q[lane][1])
          + TWIDDLE_HALF) >>> TWIDDLE_FRAC;
      twist_im[lane] = ((PRODUCT_W + 1)'(product_q[lane][2]) + (PRODUCT_W + 1)'(product_q[lane][3])
          + TWIDDLE_HALF) >>> TWIDDLE_FRAC;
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
