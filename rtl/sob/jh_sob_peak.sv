// Power of the 48 frequency cells and the strongest of them.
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

  localparam int LATENCY = 6;
  localparam int LOW_W = CELL_SUM_W / 2;
  localparam int LOW_PROD_W = CELL_SUM_W + LOW_W + 1;
  localparam int HIGH_PROD_W = 2 * CELL_SUM_W - LOW_W;

  typedef struct packed {
    logic [POWER_W-1:0] power;
    logic [CELL_POS_W-1:0] position;
  } candidate_t;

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
    ge01 = c0.power >= c1.power;
    ge02 = c0.power >= c2.power;
    ge03 = c0.power >= c3.power;
    ge12 = c1.power >= c2.power;
    ge13 = c1.power >= c3.power;
    ge23 = c2.power >= c3.power;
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

  // STAGES 1 TO 3: CELL POWER
  // Each square is formed as two partial products on the halves of one operand, added in the
  // next stage, because a whole 24-bit square misses the clock.
  logic signed [LOW_PROD_W-1:0] low_q1[NUM_CELLS][2];
  logic signed [HIGH_PROD_W-1:0] high_q1[NUM_CELLS][2];
  logic [POWER_W-1:0] square_q2[NUM_CELLS][2];
  candidate_t level0_q3[NUM_CELLS];

  for (genvar position = 0; position < NUM_CELLS; position++) begin : g_cell
    logic signed [CELL_SUM_W-1:0] part[2];
    // A cell never exceeds 2^22 in magnitude, so its power fits POWER_W bits and the top
    // bits of the squares are left unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [2*CELL_SUM_W-1:0] square[2];
    /* verilator lint_on UNUSEDSIGNAL */

    assign part[0] = dft_peak_cells[position].re;
    assign part[1] = dft_peak_cells[position].im;

    for (genvar axis = 0; axis < 2; axis++) begin : g_axis
      always_ff @(posedge clk) begin
        if (dft_peak_valid) begin
          low_q1[position][axis] <= LOW_PROD_W'(part[axis]) *
              LOW_PROD_W'(signed'({1'b0, part[axis][LOW_W-1:0]}));
          high_q1[position][axis] <= HIGH_PROD_W'(part[axis]) *
              HIGH_PROD_W'(signed'(part[axis][CELL_SUM_W-1:LOW_W]));
        end
      end

      assign square[axis] = ((2 * CELL_SUM_W)'(high_q1[position][axis]) <<< LOW_W) +
          (2 * CELL_SUM_W)'(low_q1[position][axis]);

      always_ff @(posedge clk) begin
        if (valid_q[1]) begin
          square_q2[position][axis] <= unsigned'(square[axis][POWER_W-1:0]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        level0_q3[position].power <= square_q2[position][0] + square_q2[position][1];
        level0_q3[position].position <= CELL_POS_W'(position);
      end
    end
  end

  // STAGES 4 TO 6: MAXIMUM, THE LOWER CELL ON A TIE
  candidate_t level1_q4[NUM_CELLS/4];
  candidate_t level2_q5[NUM_CELLS/16];
  candidate_t best_q6;

  for (genvar i = 0; i < NUM_CELLS / 4; i++) begin : g_level1
    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        level1_q4[i] <= strongest(level0_q3[4*i], level0_q3[4*i+1], level0_q3[4*i+2],
                                  level0_q3[4*i+3]);
      end
    end
  end

  for (genvar i = 0; i < NUM_CELLS / 16; i++) begin : g_level2
    always_ff @(posedge clk) begin
      if (valid_q[4]) begin
        level2_q5[i] <= strongest(level1_q4[4*i], level1_q4[4*i+1], level1_q4[4*i+2],
                                  level1_q4[4*i+3]);
      end
    end
  end

  // the last level has three candidates, the fourth can never win
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      best_q6 <= strongest(level2_q5[0], level2_q5[1], level2_q5[2], '0);
    end
  end

  assign peak_decide_power = best_q6.power;
  assign peak_decide_position = best_q6.position;

endmodule
