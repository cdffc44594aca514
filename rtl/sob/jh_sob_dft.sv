// Plain and half-cell 8-point DFTs across the segments of one hypothesis.
module jh_sob_dft
  import jh_sob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        seg_dft_valid,
    input sob_seg_t [NUM_SEGMENTS-1:0] seg_dft_sums,

    output sob_cell_t [CELLS_PER_HYP-1:0] dft_peak_cells  // plain m = 0 to 7, then half-cell
);

  // Simulation builds one copy for every instance.
  /*verilator no_inline_module*/

  localparam int LATENCY = 6;
  localparam int DFT_W = CELL_SUM_W;  // every partial transform stays below 2^23
  localparam int TWIDDLE_W = SEG_W + TW_W;
  localparam int HALF_PROD_W = DFT_W + TW_W;
  localparam int ROUND_BIT = TW_FRAC - 1;

  typedef logic signed [DFT_W-1:0] dft_t;
  typedef logic signed [TWIDDLE_W-1:0] twiddle_prod_t;
  typedef logic signed [HALF_PROD_W-1:0] half_prod_t;

  logic [LATENCY-1:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:1], seg_dft_valid};
    end
  end

  // STAGES 1 AND 2: HALF-CELL TWIDDLE
  twiddle_prod_t twiddle_q1[NUM_SEGMENTS][4];  // a c, b s, b c, a s
  dft_t plain_q1[NUM_SEGMENTS][2];
  dft_t input_q2[2][NUM_SEGMENTS][2];  // [half-cell][segment][part]

  for (genvar segment = 0; segment < NUM_SEGMENTS; segment++) begin : g_twiddle
    localparam logic signed [TW_W-1:0] COS = twiddle_cos(segment);
    localparam logic signed [TW_W-1:0] SIN = twiddle_sin(segment);
    dft_t rounded_re;
    dft_t rounded_im;

    always_ff @(posedge clk) begin
      if (seg_dft_valid) begin
        twiddle_q1[segment][0] <= seg_dft_sums[segment].re * COS;
        twiddle_q1[segment][1] <= seg_dft_sums[segment].im * SIN;
        twiddle_q1[segment][2] <= seg_dft_sums[segment].im * COS;
        twiddle_q1[segment][3] <= seg_dft_sums[segment].re * SIN;
        plain_q1[segment][0]   <= DFT_W'(seg_dft_sums[segment].re);
        plain_q1[segment][1]   <= DFT_W'(seg_dft_sums[segment].im);
      end
    end

    assign rounded_re = DFT_W'((twiddle_q1[segment][0] + twiddle_q1[segment][1] +
                                twiddle_prod_t'(2 ** ROUND_BIT)) >>> TW_FRAC);
    assign rounded_im = DFT_W'((twiddle_q1[segment][2] - twiddle_q1[segment][3] +
                                twiddle_prod_t'(2 ** ROUND_BIT)) >>> TW_FRAC);

    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        input_q2[0][segment][0] <= plain_q1[segment][0];
        input_q2[0][segment][1] <= plain_q1[segment][1];
        input_q2[1][segment][0] <= rounded_re;
        input_q2[1][segment][1] <= rounded_im;
      end
    end
  end

  // STAGES 3 TO 6: DECIMATION IN FREQUENCY
  sob_cell_t cells_q6[CELLS_PER_HYP];

  for (genvar position = 0; position < CELLS_PER_HYP; position++) begin : g_out
    assign dft_peak_cells[position] = cells_q6[position];
  end

  for (genvar half = 0; half < 2; half++) begin : g_dft
    dft_t sum_q3[4][2];  // x[k] + x[k+4]
    dft_t diff_q3[4][2];  // x[k] - x[k+4], with the trivial twiddles applied
    dft_t pre_q3[2][2];  // sums ahead of the 1 / sqrt(2) twiddles of k = 1 and 3
    half_prod_t prod_q4[2][2];
    dft_t sum_q4[4][2];
    dft_t diff_q4[4][2];
    dft_t sum_q5[4][2];
    dft_t diff_q5[4][2];

    for (genvar k = 0; k < 4; k++) begin : g_butterfly
      for (genvar part = 0; part < 2; part++) begin : g_part
        always_ff @(posedge clk) begin
          if (valid_q[2]) begin
            sum_q3[k][part] <= input_q2[half][k][part] + input_q2[half][k+4][part];
          end
        end
      end
    end

    // k = 0 as it is, k = 2 times -j
    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        diff_q3[0][0] <= input_q2[half][0][0] - input_q2[half][4][0];
        diff_q3[0][1] <= input_q2[half][0][1] - input_q2[half][4][1];
        diff_q3[2][0] <= input_q2[half][2][1] - input_q2[half][6][1];
        diff_q3[2][1] <= input_q2[half][6][0] - input_q2[half][2][0];
        diff_q3[1][0] <= '0;
        diff_q3[1][1] <= '0;
        diff_q3[3][0] <= '0;
        diff_q3[3][1] <= '0;
        // k = 1: (a + b) + j (b - a), k = 3: (b - a) - j (a + b)
        pre_q3[0][0] <= (input_q2[half][1][0] - input_q2[half][5][0]) +
            (input_q2[half][1][1] - input_q2[half][5][1]);
        pre_q3[0][1] <= (input_q2[half][1][1] - input_q2[half][5][1]) -
            (input_q2[half][1][0] - input_q2[half][5][0]);
        pre_q3[1][0] <= (input_q2[half][3][1] - input_q2[half][7][1]) -
            (input_q2[half][3][0] - input_q2[half][7][0]);
        pre_q3[1][1] <= (input_q2[half][7][0] - input_q2[half][3][0]) -
            (input_q2[half][3][1] - input_q2[half][7][1]);
      end
    end

    for (genvar k = 0; k < 4; k++) begin : g_carry
      for (genvar part = 0; part < 2; part++) begin : g_part
        always_ff @(posedge clk) begin
          if (valid_q[3]) begin
            sum_q4[k][part]  <= sum_q3[k][part];
            diff_q4[k][part] <= diff_q3[k][part];
          end
        end
        always_ff @(posedge clk) begin
          if (valid_q[4]) begin
            sum_q5[k][part] <= sum_q4[k][part];
          end
        end
      end
    end

    for (genvar odd = 0; odd < 2; odd++) begin : g_rotate
      for (genvar part = 0; part < 2; part++) begin : g_part
        dft_t rounded;
        always_ff @(posedge clk) begin
          if (valid_q[3]) begin
            prod_q4[odd][part] <= pre_q3[odd][part] * TW_W'(DFT_HALF);
          end
        end
        assign rounded = DFT_W'((prod_q4[odd][part] + half_prod_t'(2 ** ROUND_BIT)) >>> TW_FRAC);
        always_ff @(posedge clk) begin
          if (valid_q[4]) begin
            diff_q5[2*odd+1][part] <= rounded;
          end
        end
      end
    end

    for (genvar part = 0; part < 2; part++) begin : g_even_diff
      always_ff @(posedge clk) begin
        if (valid_q[4]) begin
          diff_q5[0][part] <= diff_q4[0][part];
          diff_q5[2][part] <= diff_q4[2][part];
        end
      end
    end

    // four-point DFTs, even outputs from the sums and odd outputs from the differences
    for (genvar odd = 0; odd < 2; odd++) begin : g_four
      dft_t g[4][2];
      dft_t p_re, p_im, q_re, q_im, e_re, e_im, f_re, f_im;
      for (genvar k = 0; k < 4; k++) begin : g_in
        assign g[k][0] = (odd == 1) ? diff_q5[k][0] : sum_q5[k][0];
        assign g[k][1] = (odd == 1) ? diff_q5[k][1] : sum_q5[k][1];
      end
      assign e_re = g[0][0] + g[2][0];
      assign e_im = g[0][1] + g[2][1];
      assign f_re = g[1][0] + g[3][0];
      assign f_im = g[1][1] + g[3][1];
      assign p_re = g[0][0] - g[2][0];
      assign p_im = g[0][1] - g[2][1];
      assign q_re = g[1][0] - g[3][0];
      assign q_im = g[1][1] - g[3][1];

      always_ff @(posedge clk) begin
        if (valid_q[5]) begin
          cells_q6[8*half+odd].re   <= CELL_SUM_W'(e_re + f_re);
          cells_q6[8*half+odd].im   <= CELL_SUM_W'(e_im + f_im);
          cells_q6[8*half+2+odd].re <= CELL_SUM_W'(p_re + q_im);
          cells_q6[8*half+2+odd].im <= CELL_SUM_W'(p_im - q_re);
          cells_q6[8*half+4+odd].re <= CELL_SUM_W'(e_re - f_re);
          cells_q6[8*half+4+odd].im <= CELL_SUM_W'(e_im - f_im);
          cells_q6[8*half+6+odd].re <= CELL_SUM_W'(p_re - q_im);
          cells_q6[8*half+6+odd].im <= CELL_SUM_W'(p_im + q_re);
        end
      end
    end
  end

endmodule
