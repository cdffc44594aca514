// Symbol source of the test burst: preamble, then PRBS or fixed-pattern payload bits.
module jh_tbg_symbols
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tbg_symbols_load,
    input logic tbg_symbols_payload_only,  // begin at the first data symbol
    // The burst record also carries the shaper's fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_tbg_burst_t tbg_symbols_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [31:0] tbg_symbols_flip,  // payload bit n inverted where bit n mod 32 is set
    input logic tbg_symbols_advance,

    output logic                        symbols_tbg_valid,  // current symbol lies in the burst
    output logic [MAX_BITS_PER_SYM-1:0] symbols_tbg_bits    // bit 0 on the in-phase sign
);

  localparam int PRBS_W = 15;
  localparam int PATTERN_PAIR_W = 4;

  logic [LEN_W-1:0] index_q;
  logic [PRBS_W-1:0] prbs_q;  // b(n-15) in the top bit, b(n-1) in bit 0
  logic [PATTERN_PAIR_W-1:0] pattern_pair_q;  // pattern and flip bits 2n and 2n + 1 next

  logic in_preamble;
  logic preamble_bit;
  logic [1:0] prbs_bits;
  logic [1:0] pattern_bits;
  logic [1:0] flip_bits;

  assign in_preamble = index_q < LEN_W'(unsigned'(PREAMBLE_LEN));
  assign preamble_bit = tbg_symbols_burst.preamble[index_q[5:0]];

  // PAYLOAD BITS
  // Polynomial x^15 + x^14 + 1: b(n) = b(n-15) xor b(n-14), two bits per QPSK symbol.
  assign prbs_bits[0] = prbs_q[14] ^ prbs_q[13];
  assign prbs_bits[1] = prbs_q[13] ^ prbs_q[12];
  assign pattern_bits = tbg_symbols_burst.pattern[{pattern_pair_q, 1'b0}+:2];
  assign flip_bits = tbg_symbols_flip[{pattern_pair_q, 1'b0}+:2];

  // The flip acts on the output only, so the PRBS runs on unflipped bits.
  always_comb begin
    symbols_tbg_bits = '0;
    if (in_preamble) begin
      symbols_tbg_bits[1:0] = {preamble_bit, preamble_bit};
    end else if (tbg_symbols_burst.fixed) begin
      symbols_tbg_bits[1:0] = pattern_bits ^ flip_bits;
    end else begin
      symbols_tbg_bits[1:0] = prbs_bits ^ flip_bits;
    end
  end

  assign symbols_tbg_valid = index_q < tbg_symbols_burst.length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q        <= '0;
      prbs_q         <= '1;
      pattern_pair_q <= '0;
    end else if (tbg_symbols_load) begin
      index_q        <= tbg_symbols_payload_only ? LEN_W'(unsigned'(PREAMBLE_LEN)) : '0;
      prbs_q         <= '1;
      pattern_pair_q <= '0;
    end else if (tbg_symbols_advance && symbols_tbg_valid) begin
      index_q <= index_q + 1'b1;
      if (!in_preamble) begin
        prbs_q         <= {prbs_q[PRBS_W-3:0], prbs_bits[0], prbs_bits[1]};
        pattern_pair_q <= pattern_pair_q + 1'b1;
      end
    end
  end

endmodule
