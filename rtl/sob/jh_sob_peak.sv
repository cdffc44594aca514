// Strongest of the 48 frequency cells by a magnitude estimate, and its exact power.
module jh_sob_peak
  import jh_sob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      dft_peak_valid,
    input sob_cell_t [NUM_CELLS-1:0] dft_peak_cells,

    output logic [   POWER_W-1:0] peak_decide_power,
    output logic [CELL_POS_W-1:0] peak_decide_position
);

  localparam int LATENCY = 7;
  localparam int PART_W = CELL_MAG_W + 1;  // signed cell part
  localparam int LOW_W = PART_W / 2;
  localparam int LOW_PROD_W = PART_W + LOW_W + 1;
  localparam int HIGH_PROD_W = 2 * PART_W - LOW_W;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic [CELL_MAG_W-1:0] magnitude_t;

  // A cell part is kept as its magnitude and sign, the magnitude of a negative part being its
  // bitwise complement, which saves a carry and gives the part back exactly.
  typedef struct packed {
    magnitude_t larger;
    magnitude_t smaller;
    logic swapped;  // the imaginary part is the larger
    logic negative_re;
    logic negative_im;
  } parts_t;

  typedef struct packed {
    logic [ESTIMATE_W-1:0] estimate;
    parts_t parts;
    logic [CELL_POS_W-1:0] position;
  } candidate_t;

  // The blend exceeds the larger part exactly where half the smaller exceeds an eighth of the
  // larger, so that test runs beside the sum instead of after it.
  function automatic logic [ESTIMATE_W-1:0] magnitude_estimate(magnitude_t larger,
                                                               magnitude_t smaller);
    logic [ESTIMATE_W-1:0] blend;
    blend = ESTIMATE_W'(larger) - ESTIMATE_W'(larger >> 3) + ESTIMATE_W'(smaller >> 1);
    return ((smaller >> 1) > (larger >> 3)) ? blend : ESTIMATE_W'(larger);
  endfunction

  // Strongest of four, the lowest on a tie. All six comparisons run side by side, so a stage
  // holds one comparator and a select.
  function automatic candidate_t strongest(candidate_t c0, candidate_t c1, candidate_t c2,
                                           candidate_t c3);
    logic ge01;
    logic ge02;
    logic ge03;
    logic ge12;
    logic ge13;
    logic ge23;
    ge01 = c0.estimate >= c1.estimate;
    ge02 = c0.estimate >= c2.estimate;
    ge03 = c0.estimate >= c3.estimate;
    ge12 = c1.estimate >= c2.estimate;
    ge13 = c1.estimate >= c3.estimate;
    ge23 = c2.estimate >= c3.estimate;
    if (ge01 && ge02 && ge03) return c0;
    else if (!ge01 && ge12 && ge13) return c1;
    else if (!ge02 && !ge12 && ge23) return c2;
    else return c3;
  endfunction

  logic [LATENCY-1:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:1], dft_peak_valid};
    end
  end

  // STAGES 1 AND 2: ESTIMATES
  // A cell never exceeds 2^22 in magnitude, so its parts keep their low CELL_MAG_W + 1 bits.
  parts_t parts_q1[NUM_CELLS];
  candidate_t level0_q2[NUM_CELLS];

  for (genvar position = 0; position < NUM_CELLS; position++) begin : g_cell
    part_t re;
    part_t im;
    magnitude_t abs_re;
    magnitude_t abs_im;

    assign re = PART_W'(dft_peak_cells[position].re);
    assign im = PART_W'(dft_peak_cells[position].im);
    assign abs_re = unsigned'(re[PART_W-1] ? ~re[CELL_MAG_W-1:0] : re[CELL_MAG_W-1:0]);
    assign abs_im = unsigned'(im[PART_W-1] ? ~im[CELL_MAG_W-1:0] : im[CELL_MAG_W-1:0]);

    always_ff @(posedge clk) begin
      if (dft_peak_valid) begin
        parts_q1[position].larger <= (abs_re >= abs_im) ? abs_re : abs_im;
        parts_q1[position].smaller <= (abs_re >= abs_im) ? abs_im : abs_re;
        parts_q1[position].swapped <= abs_re < abs_im;
        parts_q1[position].negative_re <= unsigned'(re[PART_W-1]);
        parts_q1[position].negative_im <= unsigned'(im[PART_W-1]);
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        level0_q2[position].estimate <= magnitude_estimate(
            parts_q1[position].larger, parts_q1[position].smaller
        );
        level0_q2[position].parts <= parts_q1[position];
        level0_q2[position].position <= CELL_POS_W'(position);
      end
    end
  end

  // STAGES 3 TO 5: LARGEST ESTIMATE, THE LOWER CELL ON A TIE
  // The last stage rebuilds the winner's parts from magnitude and sign.
  typedef struct packed {
    part_t re;
    part_t im;
    logic [CELL_POS_W-1:0] position;
  } winner_t;

  // the winner's estimate is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic winner_t rebuild(candidate_t best);
    magnitude_t magnitude_re;
    magnitude_t magnitude_im;
    winner_t rebuilt;
    magnitude_re = best.parts.swapped ? best.parts.smaller : best.parts.larger;
    magnitude_im = best.parts.swapped ? best.parts.larger : best.parts.smaller;
    rebuilt.re = signed'({
      best.parts.negative_re, best.parts.negative_re ? ~magnitude_re : magnitude_re
    });
    rebuilt.im = signed'({
      best.parts.negative_im, best.parts.negative_im ? ~magnitude_im : magnitude_im
    });
    rebuilt.position = best.position;
    return rebuilt;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  candidate_t level1_q3[NUM_CELLS/4];
  candidate_t level2_q4[NUM_CELLS/16];
  winner_t best_q5;

  for (genvar i = 0; i < NUM_CELLS / 4; i++) begin : g_level1
    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        level1_q3[i] <=
            strongest(level0_q2[4*i], level0_q2[4*i+1], level0_q2[4*i+2], level0_q2[4*i+3]);
      end
    end
  end

  for (genvar i = 0; i < NUM_CELLS / 16; i++) begin : g_level2
    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        level2_q4[i] <=
            strongest(level1_q3[4*i], level1_q3[4*i+1], level1_q3[4*i+2], level1_q3[4*i+3]);
      end
    end
  end

  // the last level has three candidates, the fourth can never win
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      best_q5 <= rebuild(strongest(level2_q4[0], level2_q4[1], level2_q4[2], '0));
    end
  end

  // STAGES 6 AND 7: EXACT POWER OF THE WINNER
  // Each square is formed as two partial products on the halves of one operand, and the four
  // are added in one sum.
  logic signed [LOW_PROD_W-1:0] low_q6[2];
  logic signed [HIGH_PROD_W-1:0] high_q6[2];
  logic [CELL_POS_W-1:0] position_q6;
  logic [CELL_POS_W-1:0] position_q7;
  logic [POWER_W-1:0] power_q7;
  logic signed [2*PART_W-1:0] square[2];
  part_t winner[2];

  assign winner[0] = best_q5.re;
  assign winner[1] = best_q5.im;

  for (genvar axis = 0; axis < 2; axis++) begin : g_axis
    always_ff @(posedge clk) begin
      if (valid_q[5]) begin
        low_q6[axis] <= LOW_PROD_W'(winner[axis]) *
            LOW_PROD_W'(signed'({1'b0, winner[axis][LOW_W-1:0]}));
        high_q6[axis] <= HIGH_PROD_W'(winner[axis]) *
            HIGH_PROD_W'(signed'(winner[axis][PART_W-1:LOW_W]));
      end
    end

    assign square[axis] = ((2 * PART_W)'(high_q6[axis]) <<< LOW_W) + (2 * PART_W)'(low_q6[axis]);
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      position_q6 <= best_q5.position;
    end
    if (valid_q[6]) begin
      position_q7 <= position_q6;
      power_q7 <= POWER_W'(unsigned'(square[0] + square[1]));
    end
  end

  assign peak_decide_power = power_q7;
  assign peak_decide_position = position_q7;

endmodule
