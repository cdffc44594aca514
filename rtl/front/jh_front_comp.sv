// Digital compensation of the amplifier gain, aligned to the sample the amplifier applied it to.
module jh_front_comp
  import jh_pkg::*;
  import jh_front_tables_pkg::*;
#(
    parameter int SAMPLE_W = 18,
    parameter int SAMPLE_FRAC = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [GAIN_W-1:0] amp_gain,
    input logic [       5:0] amp_latency,
    input logic [GAIN_W-1:0] gain_ref,

    input logic                                 dc_valid,
    input logic [       1:0][1:0][SAMPLE_W-1:0] dc_pair,
    input logic [TICK_W-1:0]                    dc_tick,

    output logic           front_chan_valid,
    output jh_front_pair_t front_chan_pair
);

  localparam int HISTORY = 64;  // a power of two, so every index of amp_latency - 1 is inside
  localparam int DIFF_W = GAIN_W + 1;
  localparam int FACTOR_W = MANT_W + 1;  // 2.17
  localparam int PRODUCT_W = SAMPLE_W + FACTOR_W;
  localparam int SHIFT_BASE = SAMPLE_FRAC + MANT_FRAC;
  localparam int SHIFT_W = 6;
  localparam logic [SHIFT_W-1:0] SHIFT_TOP = SHIFT_W'(SHIFT_BASE - 1);
  localparam logic signed [FRONT_W-1:0] OUT_MAX = FRONT_W'((1 << (FRONT_W - 1)) - 1);
  localparam logic signed [FRONT_W-1:0] OUT_MIN = FRONT_W'(1 << (FRONT_W - 1));

  // GAIN HISTORY
  // Entry j holds the word that was on the amplifier port j + 1 cycles ago. It runs through reset,
  // because the amplifier goes on applying the words it was given.
  logic [GAIN_W-1:0] history_q[HISTORY];

  always_ff @(posedge clk) begin
    history_q[0] <= amp_gain;
    for (int j = 1; j < HISTORY; j++) begin
      history_q[j] <= history_q[j-1];
    end
  end

  // FACTOR PIPELINE
  // The word the amplifier applies to the ADC pair of this cycle is selected now, and its factor
  // 10^((gain_ref - g) / 320) is ready four cycles later, when the pair reaches the multiplier.
  logic [GAIN_W-1:0] applied_q;
  logic signed [DIFF_W-1:0] diff_q;
  logic [MANT_W-1:0] whole_q;
  logic [MANT_W-1:0] fine_q;
  logic signed [4:0] exp_table_q;
  // Each multiplier reads its own copy of the factor, kept apart in synthesis.
  (* keep *) logic [FACTOR_W-1:0] factor_q[2][2];
  logic signed [4:0] factor_exp_q;
  logic [6:0] whole_index;
  logic [2*MANT_W-1:0] factor_product;

  assign whole_index = $unsigned(7'(diff_q >>> 4)) + 7'd64;
  assign factor_product = whole_q * fine_q;

  always_ff @(posedge clk) begin
    applied_q <= (amp_latency == '0) ? amp_gain : history_q[amp_latency-1'b1];
    diff_q <= $signed({1'b0, gain_ref}) - $signed({1'b0, applied_q});
    whole_q <= WHOLE_DB_MANT[whole_index];
    exp_table_q <= WHOLE_DB_EXP[whole_index];
    fine_q <= FINE_DB_MANT[diff_q[3:0]];
    for (int sample = 0; sample < 2; sample ++) begin
      for (int part = 0; part < 2; part++) begin
        factor_q[sample][part] <= FACTOR_W'(factor_product >> MANT_FRAC);
      end
    end
    factor_exp_q <= exp_table_q;
  end

  // SAMPLE DELAY
  logic [1:0] delay_valid_q;
  logic [1:0][1:0][1:0][SAMPLE_W-1:0] delay_pair_q;
  logic [1:0][TICK_W-1:0] delay_tick_q;

  always_ff @(posedge clk) begin
    delay_pair_q <= {delay_pair_q[0], dc_pair};
    delay_tick_q <= {delay_tick_q[0], dc_tick};
  end

  // MULTIPLY
  logic product_valid_q;
  logic signed [PRODUCT_W-1:0] product_q[2][2];
  logic [SHIFT_W-1:0] product_shift_q;
  logic [TICK_W-1:0] product_tick_q;

  always_ff @(posedge clk) begin
    for (int sample = 0; sample < 2; sample ++) begin
      for (int part = 0; part < 2; part++) begin
        product_q[sample][part] <= PRODUCT_W'($signed(delay_pair_q[1][sample][part])) *
            PRODUCT_W'($signed({1'b0, factor_q[sample][part]}));
      end
    end
    // round half up: shift by all but one place, add one, shift the last place
    product_shift_q <= SHIFT_TOP - $unsigned(SHIFT_W'(factor_exp_q));
    product_tick_q  <= delay_tick_q[1];
  end

  // SHIFT, ROUND AND SATURATE
  logic signed [PRODUCT_W-1:0] shifted  [2][2];
  logic signed [PRODUCT_W-1:0] rounded  [2][2];
  logic signed [  FRONT_W-1:0] saturated[2][2];

  always_comb begin
    for (int sample = 0; sample < 2; sample ++) begin
      for (int part = 0; part < 2; part++) begin
        shifted[sample][part] = product_q[sample][part] >>> product_shift_q;
        rounded[sample][part] = (shifted[sample][part] + PRODUCT_W'(1)) >>> 1;
        if (rounded[sample][part] > PRODUCT_W'(OUT_MAX)) begin
          saturated[sample][part] = OUT_MAX;
        end else if (rounded[sample][part] < PRODUCT_W'(OUT_MIN)) begin
          saturated[sample][part] = OUT_MIN;
        end else begin
          saturated[sample][part] = FRONT_W'(rounded[sample][part]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    front_chan_pair.s0.re <= saturated[0][0];
    front_chan_pair.s0.im <= saturated[0][1];
    front_chan_pair.s1.re <= saturated[1][0];
    front_chan_pair.s1.im <= saturated[1][1];
    front_chan_pair.tick  <= product_tick_q;
  end

  // VALID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
      product_valid_q <= 1'b0;
      front_chan_valid <= 1'b0;
    end else begin
      delay_valid_q <= {delay_valid_q[0], dc_valid};
      product_valid_q <= delay_valid_q[1];
      front_chan_valid <= product_valid_q;
    end
  end

endmodule
