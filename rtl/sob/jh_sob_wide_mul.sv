// Unsigned product of two wide operands, split into 16-bit limbs over five stages.
module jh_sob_wide_mul #(
    parameter int A_W = 44,
    parameter int B_W = 40
) (
    input logic clk,

    input  logic [    A_W-1:0] a,
    input  logic [    B_W-1:0] b,
    input  logic [        4:0] enable,  // one per stage
    output logic [A_W+B_W-1:0] product
);

  // Simulation builds one copy for every instance.
  /*verilator no_inline_module*/

  localparam int LIMB_W = 16;
  localparam int A_LIMBS = (A_W + LIMB_W - 1) / LIMB_W;
  localparam int B_LIMBS = (B_W + LIMB_W - 1) / LIMB_W;
  localparam int DIAGONALS = A_LIMBS + B_LIMBS - 1;
  localparam int PAIRS = (DIAGONALS + 1) / 2;
  localparam int OUT_W = A_W + B_W;
  localparam int PART_W = 2 * LIMB_W;
  localparam int DIAG_W = PART_W + 2;
  localparam int PAIR_W = DIAG_W + LIMB_W + 1;

  logic [A_LIMBS*LIMB_W-1:0] a_padded;
  logic [B_LIMBS*LIMB_W-1:0] b_padded;

  always_comb begin
    a_padded = '0;
    a_padded[A_W-1:0] = a;
    b_padded = '0;
    b_padded[B_W-1:0] = b;
  end

  // STAGE 1: OPERANDS
  // Every limb product takes its own copy of its two limbs, so an operand bit drives the
  // sixteen partial products of one multiplier only. The copies are kept because synthesis
  // otherwise joins equal registers, which also takes in a caller's register of the same value.
  (* keep *) logic [LIMB_W-1:0] a_limb_q1[A_LIMBS][B_LIMBS];
  (* keep *) logic [LIMB_W-1:0] b_limb_q1[A_LIMBS][B_LIMBS];

  for (genvar i = 0; i < A_LIMBS; i++) begin : g_a_copy
    for (genvar j = 0; j < B_LIMBS; j++) begin : g_b_copy
      always_ff @(posedge clk) begin
        if (enable[0]) begin
          a_limb_q1[i][j] <= a_padded[i*LIMB_W+:LIMB_W];
          b_limb_q1[i][j] <= b_padded[j*LIMB_W+:LIMB_W];
        end
      end
    end
  end

  // STAGE 2: LIMB PRODUCTS
  logic [PART_W-1:0] part_q2[A_LIMBS][B_LIMBS];

  for (genvar i = 0; i < A_LIMBS; i++) begin : g_a
    for (genvar j = 0; j < B_LIMBS; j++) begin : g_b
      always_ff @(posedge clk) begin
        if (enable[1]) begin
          part_q2[i][j] <= a_limb_q1[i][j] * b_limb_q1[i][j];
        end
      end
    end
  end

  // STAGE 3: DIAGONAL SUMS
  logic [DIAG_W-1:0] diag_q3[DIAGONALS];

  for (genvar d = 0; d < DIAGONALS; d++) begin : g_diag
    logic [DIAG_W-1:0] sum;
    always_comb begin
      sum = '0;
      for (int i = 0; i < A_LIMBS; i++) begin
        if (d - i >= 0 && d - i < B_LIMBS) begin
          sum = sum + DIAG_W'(part_q2[i][d-i]);
        end
      end
    end
    always_ff @(posedge clk) begin
      if (enable[2]) begin
        diag_q3[d] <= sum;
      end
    end
  end

  // STAGE 4: NEIGHBOUR DIAGONALS
  logic [PAIR_W-1:0] pair_q4[PAIRS];

  for (genvar q = 0; q < PAIRS; q++) begin : g_pair
    logic [PAIR_W-1:0] sum;
    if (2 * q + 1 < DIAGONALS) begin : g_two
      assign sum = PAIR_W'(diag_q3[2*q]) + (PAIR_W'(diag_q3[2*q+1]) << LIMB_W);
    end else begin : g_one
      assign sum = PAIR_W'(diag_q3[2*q]);
    end
    always_ff @(posedge clk) begin
      if (enable[3]) begin
        pair_q4[q] <= sum;
      end
    end
  end

  // STAGE 5: FINAL SUM
  logic [OUT_W-1:0] total;

  always_comb begin
    total = '0;
    for (int q = 0; q < PAIRS; q++) begin
      total = total + (OUT_W'(pair_q4[q]) << (2 * LIMB_W * q));
    end
  end

  always_ff @(posedge clk) begin
    if (enable[4]) begin
      product <= total;
    end
  end

endmodule
