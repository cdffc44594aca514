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

  localparam int LATENCY = 5;

  typedef struct packed {
    logic [POWER_W-1:0] power;
    logic [CELL_POS_W-1:0] position;
  } candidate_t;

  function automatic candidate_t stronger(candidate_t first, candidate_t second);
    return (second.power > first.power) ? second : first;
  endfunction

  logic [LATENCY-1:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:1], dft_peak_valid};
    end
  end

  // STAGES 1 AND 2: CELL POWER
  logic [POWER_W-1:0] square_q1[NUM_CELLS][2];
  candidate_t level0_q2[NUM_CELLS];

  for (genvar position = 0; position < NUM_CELLS; position++) begin : g_cell
    // A cell never exceeds 2^22 in magnitude, so its power fits POWER_W bits and the top
    // bits of the squares are left unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [2*CELL_SUM_W-1:0] re_square;
    logic signed [2*CELL_SUM_W-1:0] im_square;
    /* verilator lint_on UNUSEDSIGNAL */
    assign re_square = dft_peak_cells[position].re * dft_peak_cells[position].re;
    assign im_square = dft_peak_cells[position].im * dft_peak_cells[position].im;

    always_ff @(posedge clk) begin
      if (dft_peak_valid) begin
        square_q1[position][0] <= unsigned'(re_square[POWER_W-1:0]);
        square_q1[position][1] <= unsigned'(im_square[POWER_W-1:0]);
      end
    end
    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        level0_q2[position].power <= square_q1[position][0] + square_q1[position][1];
        level0_q2[position].position <= CELL_POS_W'(position);
      end
    end
  end

  // STAGES 3 TO 5: MAXIMUM, THE LOWER CELL ON A TIE
  candidate_t level1[NUM_CELLS/2];
  candidate_t level2_q3[NUM_CELLS/4];
  candidate_t level3[NUM_CELLS/8];
  candidate_t level4_q4[NUM_CELLS/16];
  candidate_t best01;
  candidate_t best_q5;

  for (genvar i = 0; i < NUM_CELLS / 2; i++) begin : g_level1
    assign level1[i] = stronger(level0_q2[2*i], level0_q2[2*i+1]);
  end
  for (genvar i = 0; i < NUM_CELLS / 4; i++) begin : g_level2
    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        level2_q3[i] <= stronger(level1[2*i], level1[2*i+1]);
      end
    end
  end
  for (genvar i = 0; i < NUM_CELLS / 8; i++) begin : g_level3
    assign level3[i] = stronger(level2_q3[2*i], level2_q3[2*i+1]);
  end
  for (genvar i = 0; i < NUM_CELLS / 16; i++) begin : g_level4
    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        level4_q4[i] <= stronger(level3[2*i], level3[2*i+1]);
      end
    end
  end

  assign best01 = stronger(level4_q4[0], level4_q4[1]);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      best_q5 <= stronger(best01, level4_q4[2]);
    end
  end

  assign peak_decide_power = best_q5.power;
  assign peak_decide_position = best_q5.position;

endmodule
