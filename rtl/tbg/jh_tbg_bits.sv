// Payload bit stream of the test burst, PRBS or fixed pattern, with the flip word applied.
module jh_tbg_bits
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        tbg_bits_load,
    input logic        tbg_bits_fixed,
    input logic [31:0] tbg_bits_pattern,
    input logic [31:0] tbg_bits_flip,     // bit n inverted where bit n mod 32 is set
    input logic [ 2:0] tbg_bits_step,     // bits taken this cycle, 0 to 4

    output logic [MAX_BITS_PER_SYM-1:0] bits_tbg_next  // b(n) in bit 0 to b(n+3) in bit 3
);

  localparam int PRBS_W = 15;
  localparam int POSITION_W = 5;

  logic [PRBS_W-1:0] prbs_q;  // b(n-15) in the top bit, b(n-1) in bit 0
  logic [PRBS_W-1:0] prbs_next;
  logic [POSITION_W-1:0] position_q;  // n mod 32
  logic [MAX_BITS_PER_SYM-1:0] prbs_bits;
  logic [MAX_BITS_PER_SYM-1:0] pattern_bits;
  logic [MAX_BITS_PER_SYM-1:0] flip_bits;

  // NEXT FOUR BITS
  // Polynomial x^15 + x^14 + 1, b(n) = b(n-15) xor b(n-14), so the state holds four bits ahead.
  always_comb begin
    for (int j = 0; j < MAX_BITS_PER_SYM; j++) begin
      prbs_bits[j] = prbs_q[PRBS_W-1-j] ^ prbs_q[PRBS_W-2-j];
      pattern_bits[j] = tbg_bits_pattern[position_q+POSITION_W'(unsigned'(j))];
      flip_bits[j] = tbg_bits_flip[position_q+POSITION_W'(unsigned'(j))];
    end
  end

  assign bits_tbg_next = (tbg_bits_fixed ? pattern_bits : prbs_bits) ^ flip_bits;

  // ADVANCE
  // The flip acts on the output only, so the PRBS runs on unflipped bits.
  always_comb begin
    case (tbg_bits_step)
      3'd1: prbs_next = {prbs_q[PRBS_W-2:0], prbs_bits[0]};
      3'd2: prbs_next = {prbs_q[PRBS_W-3:0], prbs_bits[0], prbs_bits[1]};
      3'd3: prbs_next = {prbs_q[PRBS_W-4:0], prbs_bits[0], prbs_bits[1], prbs_bits[2]};
      3'd4:
      prbs_next = {prbs_q[PRBS_W-5:0], prbs_bits[0], prbs_bits[1], prbs_bits[2], prbs_bits[3]};
      default: prbs_next = prbs_q;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_q     <= '1;
      position_q <= '0;
    end else if (tbg_bits_load) begin
      prbs_q     <= '1;
      position_q <= '0;
    end else if (tbg_bits_step != '0) begin
      prbs_q     <= prbs_next;
      position_q <= position_q + POSITION_W'(tbg_bits_step);
    end
  end

endmodule
