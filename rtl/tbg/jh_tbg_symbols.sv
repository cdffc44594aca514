// Symbol source of the test burst: preamble, then payload symbols of m bits each.
module jh_tbg_symbols
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tbg_symbols_load,
    // The burst record also carries the shaper's fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_tbg_burst_t tbg_symbols_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tbg_symbols_advance,

    output logic                        symbols_tbg_valid,     // current symbol lies in the burst
    output logic                        symbols_tbg_preamble,
    output logic [MAX_BITS_PER_SYM-1:0] symbols_tbg_bits       // b0 to b(m-1), zero above
);

  logic [LEN_W-1:0] index_q;
  logic in_preamble;
  logic preamble_bit;
  logic [2:0] bits_per_sym;
  logic [2:0] step;
  logic [MAX_BITS_PER_SYM-1:0] payload_bits;
  logic [MAX_BITS_PER_SYM-1:0] payload_mask;

  assign in_preamble = index_q < LEN_W'(unsigned'(PREAMBLE_LEN));
  assign preamble_bit = tbg_symbols_burst.preamble[index_q[5:0]];
  assign bits_per_sym = bits_per_symbol(tbg_symbols_burst.modulation);
  assign symbols_tbg_valid = index_q < tbg_symbols_burst.length;
  assign step = (tbg_symbols_advance && symbols_tbg_valid && !in_preamble) ? bits_per_sym : 3'd0;

  // PAYLOAD BITS
  jh_tbg_bits u_bits (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbg_bits_load   (tbg_symbols_load),
      .tbg_bits_fixed  (tbg_symbols_burst.fixed),
      .tbg_bits_pattern(tbg_symbols_burst.pattern),
      .tbg_bits_flip   (tbg_symbols_burst.flip),
      .tbg_bits_step   (step),
      .bits_tbg_next   (payload_bits)
  );

  always_comb begin
    for (int j = 0; j < MAX_BITS_PER_SYM; j++) begin
      payload_mask[j] = 3'(unsigned'(j)) < bits_per_sym;
    end
  end

  // A preamble symbol carries its bit on both rails.
  assign symbols_tbg_preamble = in_preamble;
  assign symbols_tbg_bits = in_preamble ? MAX_BITS_PER_SYM'({preamble_bit, preamble_bit})
      : payload_bits & payload_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (tbg_symbols_load) begin
      index_q <= '0;
    end else if (tbg_symbols_advance && symbols_tbg_valid) begin
      index_q <= index_q + 1'b1;
    end
  end

endmodule
