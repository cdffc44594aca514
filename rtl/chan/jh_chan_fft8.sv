// Eight-point transform of one lane's branch sums, once per frame, radix 2 decimation in frequency.
module jh_chan_fft8
  import jh_chan_coeffs_pkg::*;
#(
    parameter int IN_W  = 20,
    parameter int OUT_W = 23
) (
    input logic clk,
    input logic rst_n,

    input logic                      branch_valid,
    input logic [7:0][1:0][IN_W-1:0] branch_sums,

    output logic                       fft8_valid,
    output logic [7:0][1:0][OUT_W-1:0] fft8_out
);

  localparam int RE = 0;
  localparam int IM = 1;
  localparam int SUM_W = IN_W + 1;
  localparam int ROTATED_W = IN_W + 2;
  localparam int SCALED_W = ROTATED_W + TWIDDLE_W;

  // VALID PIPELINE
  logic [3:0] stage_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:0], branch_valid};
    end
  end

  assign fft8_valid = stage_valid_q[3];

  // FIRST BUTTERFLIES
  // The outputs for odd bins are twiddled by W8^c. W8^2 is a swap, and W8^1 and W8^3 are
  // formed as sums here and scaled by the square root of one half in the next stage.
  logic signed [SUM_W-1:0] sum_q[4][2];  // x[c] + x[c+4]
  logic signed [SUM_W-1:0] difference0_q[2];  // x[0] - x[4]
  logic signed [SUM_W-1:0] difference2_q[2];  // (x[2] - x[6]) x -j
  logic signed [ROTATED_W-1:0] rotated1_q[2];  // (x[1] - x[5]) x (1 - j)
  logic signed [ROTATED_W-1:0] rotated3_q[2];  // (x[3] - x[7]) x (-1 - j)

  logic signed [SUM_W-1:0] difference[4][2];

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int part = 0; part < 2; part++) begin
        difference[c][part] = SUM_W'($signed(branch_sums[c][part])) -
            SUM_W'($signed(branch_sums[c+4][part]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (branch_valid) begin
      for (int c = 0; c < 4; c++) begin
        for (int part = 0; part < 2; part++) begin
          sum_q[c][part] <= SUM_W'($signed(branch_sums[c][part])) +
              SUM_W'($signed(branch_sums[c+4][part]));
        end
      end
      difference0_q <= difference[0];
      difference2_q[RE] <= difference[2][IM];
      difference2_q[IM] <= -difference[2][RE];
      rotated1_q[RE] <= ROTATED_W'(difference[1][RE]) + ROTATED_W'(difference[1][IM]);
      rotated1_q[IM] <= ROTATED_W'(difference[1][IM]) - ROTATED_W'(difference[1][RE]);
      rotated3_q[RE] <= ROTATED_W'(difference[3][IM]) - ROTATED_W'(difference[3][RE]);
      rotated3_q[IM] <= -ROTATED_W'(difference[3][RE]) - ROTATED_W'(difference[3][IM]);
    end
  end

  // SCALE BY THE SQUARE ROOT OF ONE HALF
  logic signed [SUM_W-1:0] sum_scale_q[4][2];
  logic signed [SUM_W-1:0] difference0_scale_q[2];
  logic signed [SUM_W-1:0] difference2_scale_q[2];
  logic signed [SCALED_W-1:0] scaled1_q[2];
  logic signed [SCALED_W-1:0] scaled3_q[2];

  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      sum_scale_q <= sum_q;
      difference0_scale_q <= difference0_q;
      difference2_scale_q <= difference2_q;
      for (int part = 0; part < 2; part++) begin
        scaled1_q[part] <= SCALED_W'(rotated1_q[part] * SQRT_HALF);
        scaled3_q[part] <= SCALED_W'(rotated3_q[part] * SQRT_HALF);
      end
    end
  end

  // ROUND
  logic signed [SUM_W-1:0] sum_round_q[4][2];
  logic signed [SUM_W-1:0] odd_round_q[4][2];

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      sum_round_q <= sum_scale_q;
      odd_round_q[0] <= difference0_scale_q;
      odd_round_q[2] <= difference2_scale_q;
      for (int part = 0; part < 2; part++) begin
        odd_round_q[1][part] <= SUM_W'((scaled1_q[part] + (SCALED_W'(1) <<< (SQRT_HALF_FRAC - 1)))
            >>> SQRT_HALF_FRAC);
        odd_round_q[3][part] <= SUM_W'((scaled3_q[part] + (SCALED_W'(1) <<< (SQRT_HALF_FRAC - 1)))
            >>> SQRT_HALF_FRAC);
      end
    end
  end

  // 4-POINT TRANSFORMS OF THE EVEN AND ODD HALVES
  logic signed [OUT_W-1:0] even_out[4][2];
  logic signed [OUT_W-1:0] odd_out [4][2];

  jh_chan_dft4 #(
      .IN_W (SUM_W),
      .OUT_W(OUT_W)
  ) u_even (
      .in_value (sum_round_q),
      .out_value(even_out)
  );

  jh_chan_dft4 #(
      .IN_W (SUM_W),
      .OUT_W(OUT_W)
  ) u_odd (
      .in_value (odd_round_q),
      .out_value(odd_out)
  );

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      for (int m = 0; m < 4; m++) begin
        for (int part = 0; part < 2; part++) begin
          fft8_out[2*m][part]   <= $unsigned(even_out[m][part]);
          fft8_out[2*m+1][part] <= $unsigned(odd_out[m][part]);
        end
      end
    end
  end

endmodule
