// Es/N0 in 1/16 dB from a burst's decision-directed signal and power sums.
module jh_demap_esn0
  import jh_pkg::*;
#(
    parameter int POWER_SUM_W  = 37,
    parameter int WEIGHT_SUM_W = 43,
    parameter int REAL_SUM_W   = 39,
    parameter int IMAG_SUM_W   = 39
) (
    input logic clk,
    input logic rst_n,

    input logic                           end_valid,
    input logic        [       CTX_W-1:0] end_ctx,
    input logic        [ POWER_SUM_W-1:0] end_power_sum,
    input logic        [WEIGHT_SUM_W-1:0] end_weight_sum,
    input logic        [  REAL_SUM_W-1:0] end_real_sum,
    input logic signed [  IMAG_SUM_W-1:0] end_imag_sum,

    output logic          demap_report_valid,
    output jh_demap_end_t demap_report_end
);

  // Es/N0 is S / N with S = |sum y D*|^2 and N = sum |D|^2 sum |y|^2 - S, D being the integer
  // point of each decision, which a gain or phase error of the symbols leaves unchanged. Both
  // terms are exact 78-bit integers, and N is never negative.
  localparam int SUM_W = 78;
  localparam int FRAC_W = 10;
  localparam int INDEX_W = 8;
  localparam int SUM_POS_W = $clog2(SUM_W);
  localparam int LOG_W = SUM_POS_W + FRAC_W + 1;
  localparam int DIFF_W = LOG_W + 2;
  localparam int DB_SCALE_W = 12;
  localparam int DB_SHIFT = FRAC_W + 6;
  localparam int PROD_W = DIFF_W + DB_SCALE_W + 1;
  localparam logic signed [PROD_W-1:0] DB_SCALE = 3083;  // 160 log10(2) x 2^6
  localparam logic signed [PROD_W-1:0] DB_HALF = 1 <<< (DB_SHIFT - 1);

  // VALID AND CONTEXT
  localparam int STAGES = 10;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][CTX_W-1:0] ctx_q;

  jh_tag_shift #(
      .STAGES(STAGES),
      .TAG_W (CTX_W)
  ) u_tag_shift (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (end_valid),
      .in_tag     (end_ctx),
      .flush      (1'b0),
      .stage_valid(valid_q),
      .stage_tag  (ctx_q)
  );

  logic ei_valid_q;
  logic ep_valid_q;
  logic es_valid_q;
  logic et_valid_q;
  logic eu_valid_q;
  logic ec_valid_q;
  logic el_valid_q;
  logic en_valid_q;
  logic eg_valid_q;
  logic ed_valid_q;

  assign {ed_valid_q, eg_valid_q, en_valid_q, el_valid_q, ec_valid_q, eu_valid_q, et_valid_q,
          es_valid_q, ep_valid_q, ei_valid_q} = valid_q;

  // STAGE 1: SUMS IN
  // The sums arrive with the last symbol's accumulation still in front of them, so they are
  // registered before the multipliers.
  logic [POWER_SUM_W-1:0] ei_power_sum_q;
  logic [WEIGHT_SUM_W-1:0] ei_weight_sum_q;
  logic [REAL_SUM_W-1:0] ei_real_sum_q;
  logic signed [IMAG_SUM_W-1:0] ei_imag_sum_q;

  always_ff @(posedge clk) begin
    if (end_valid) begin
      ei_power_sum_q  <= end_power_sum;
      ei_weight_sum_q <= end_weight_sum;
      ei_real_sum_q   <= end_real_sum;
      ei_imag_sum_q   <= end_imag_sum;
    end
  end

  // STAGE 2: PARTIAL PRODUCTS
  // Each square is split on both operands into three parts, of FIRST_W bits on the first and
  // PART_W bits on the second, and the power product into four parts of WEIGHT_PART_W bits of
  // the weight by three of PART_W bits of the power, so that no multiplier is wider than 15 by
  // 13 bits. The top parts of the signed imaginary sum are signed.
  localparam int FIRST_W = 15;
  localparam int PART_W = 13;
  localparam int WEIGHT_PART_W = 11;
  localparam int FIRSTS_W = 3 * FIRST_W;
  localparam int PARTS_W = 3 * PART_W;
  localparam int WEIGHT_PARTS_W = 4 * WEIGHT_PART_W;
  localparam int PP_W = FIRST_W + PART_W + 2;  // every partial product, signed

  logic [FIRSTS_W-1:0] real_firsts;
  logic [FIRSTS_W-1:0] imag_firsts;
  logic [WEIGHT_PARTS_W-1:0] weight_parts;
  logic [PARTS_W-1:0] real_parts;
  logic [PARTS_W-1:0] imag_parts;
  logic [PARTS_W-1:0] power_parts;
  logic signed [PP_W-1:0] imag_prod[3][3];
  logic [2:0][2:0][PP_W-1:0] ep_real_q;
  logic [2:0][2:0][PP_W-1:0] ep_imag_q;
  logic [3:0][2:0][PP_W-1:0] ep_power_q;

  assign real_firsts  = FIRSTS_W'(ei_real_sum_q);
  assign imag_firsts  = unsigned'(FIRSTS_W'(ei_imag_sum_q));
  assign weight_parts = WEIGHT_PARTS_W'(ei_weight_sum_q);
  assign real_parts   = ei_real_sum_q;
  assign imag_parts   = unsigned'(ei_imag_sum_q);
  assign power_parts  = PARTS_W'(ei_power_sum_q);

  function automatic logic signed [PP_W-1:0] signed_first(logic [FIRSTS_W-1:0] value, int h);
    return h == 2 ? PP_W'(signed'(value[FIRSTS_W-1:2*FIRST_W]))
        : PP_W'(signed'({1'b0, value[FIRST_W*h+:FIRST_W]}));
  endfunction

  function automatic logic signed [PP_W-1:0] signed_part(logic [PARTS_W-1:0] value, int k);
    return k == 2 ? PP_W'(signed'(value[PARTS_W-1:2*PART_W]))
        : PP_W'(signed'({1'b0, value[PART_W*k+:PART_W]}));
  endfunction

  always_comb begin
    for (int h = 0; h < 3; h++) begin
      for (int k = 0; k < 3; k++) begin
        imag_prod[h][k] = signed_first(imag_firsts, h) * signed_part(imag_parts, k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ei_valid_q) begin
      for (int h = 0; h < 3; h++) begin
        for (int k = 0; k < 3; k++) begin
          ep_real_q[h][k] <= PP_W'(real_firsts[FIRST_W*h+:FIRST_W])
              * PP_W'(real_parts[PART_W*k+:PART_W]);
          ep_imag_q[h][k] <= unsigned'(imag_prod[h][k]);
        end
      end
      for (int h = 0; h < 4; h++) begin
        for (int k = 0; k < 3; k++) begin
          ep_power_q[h][k] <= PP_W'(weight_parts[WEIGHT_PART_W*h+:WEIGHT_PART_W])
              * PP_W'(power_parts[PART_W*k+:PART_W]);
        end
      end
    end
  end

  // STAGE 3: HALVES OF EACH PRODUCT
  // The terms are sums of the partial products, too long for one carry chain in a cycle, so the
  // low and high halves of each product are added apart. The carries of the low halves join the
  // high halves later.
  localparam int HALF_W = SUM_W / 2;

  logic [2:0][3:0][2:0][SUM_W-1:0] placed;  // real, imaginary, power
  logic [2:0][HALF_W+3:0] es_low_q;
  logic [2:0][HALF_W-1:0] es_high_q;
  logic [2:0][HALF_W+3:0] low_sum;
  logic [2:0][HALF_W-1:0] high_sum;

  always_comb begin
    placed = '0;
    for (int h = 0; h < 3; h++) begin
      for (int k = 0; k < 3; k++) begin
        placed[0][h][k] = SUM_W'(ep_real_q[h][k]) << (FIRST_W * h + PART_W * k);
        placed[1][h][k] = unsigned'(SUM_W'(signed'(ep_imag_q[h][k]))) << (FIRST_W * h + PART_W * k);
      end
    end
    for (int h = 0; h < 4; h++) begin
      for (int k = 0; k < 3; k++) begin
        placed[2][h][k] = SUM_W'(ep_power_q[h][k]) << (WEIGHT_PART_W * h + PART_W * k);
      end
    end
    for (int t = 0; t < 3; t++) begin
      low_sum[t]  = '0;
      high_sum[t] = '0;
      for (int h = 0; h < 4; h++) begin
        for (int k = 0; k < 3; k++) begin
          low_sum[t]  = low_sum[t] + (HALF_W + 4)'(placed[t][h][k][HALF_W-1:0]);
          high_sum[t] = high_sum[t] + placed[t][h][k][SUM_W-1:HALF_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ep_valid_q) begin
      es_low_q  <= low_sum;
      es_high_q <= high_sum;
    end
  end

  // STAGE 4: HALVES OF THE SIGNAL TERM
  logic [HALF_W+4:0] et_signal_lo_q;
  logic [HALF_W-1:0] et_signal_hi_q;
  logic [HALF_W+3:0] et_power_lo_q;
  logic [HALF_W-1:0] et_power_hi_q;

  always_ff @(posedge clk) begin
    if (es_valid_q) begin
      et_signal_lo_q <= (HALF_W + 5)'(es_low_q[0]) + (HALF_W + 5)'(es_low_q[1]);
      et_signal_hi_q <= es_high_q[0] + es_high_q[1];
      et_power_lo_q  <= es_low_q[2];
      et_power_hi_q  <= es_high_q[2];
    end
  end

  // STAGE 5: SIGNAL TERM AND HALVES OF THE NOISE TERM
  logic [SUM_W-1:0] eu_signal_q;
  logic signed [HALF_W+5:0] eu_noise_lo_q;
  logic [HALF_W-1:0] eu_noise_hi_q;

  always_ff @(posedge clk) begin
    if (et_valid_q) begin
      eu_signal_q <= {
        et_signal_hi_q + HALF_W'(et_signal_lo_q[HALF_W+4:HALF_W]), et_signal_lo_q[HALF_W-1:0]
      };
      eu_noise_lo_q <= signed'((HALF_W + 6)'(et_power_lo_q) - (HALF_W + 6)'(et_signal_lo_q));
      eu_noise_hi_q <= et_power_hi_q - et_signal_hi_q;
    end
  end

  // STAGE 6: NOISE TERM
  logic [SUM_W-1:0] ec_signal_q;
  logic [SUM_W-1:0] ec_noise_q;

  always_ff @(posedge clk) begin
    if (eu_valid_q) begin
      ec_signal_q <= eu_signal_q;
      ec_noise_q <= {
        eu_noise_hi_q + unsigned'(HALF_W'(signed'(eu_noise_lo_q[HALF_W+5:HALF_W]))),
        eu_noise_lo_q[HALF_W-1:0]
      };
    end
  end

  function automatic logic [SUM_POS_W-1:0] leading_one(logic [SUM_W-1:0] value);
    leading_one = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) leading_one = SUM_POS_W'(unsigned'(i));
    end
  endfunction

  // STAGE 7: LEADING ONES
  logic [SUM_W-1:0] el_noise_q;
  logic [SUM_W-1:0] el_signal_q;
  logic [SUM_POS_W-1:0] el_noise_pos_q;
  logic [SUM_POS_W-1:0] el_signal_pos_q;

  always_ff @(posedge clk) begin
    if (ec_valid_q) begin
      el_noise_q      <= ec_noise_q;
      el_signal_q     <= ec_signal_q;
      el_noise_pos_q  <= leading_one(ec_noise_q);
      el_signal_pos_q <= leading_one(ec_signal_q);
    end
  end

  // STAGE 8: NORMALIZE
  // The leading one lands on the top bit, and the bits below it index the table.
  logic [INDEX_W-1:0] en_noise_index_q;
  logic [INDEX_W-1:0] en_signal_index_q;
  logic [SUM_POS_W-1:0] en_noise_pos_q;
  logic [SUM_POS_W-1:0] en_signal_pos_q;
  // Only the bits under the leading one index the table.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W+INDEX_W-1:0] noise_norm;
  logic [SUM_W+INDEX_W-1:0] signal_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign noise_norm  = {el_noise_q, INDEX_W'(0)} << (SUM_W - 1 - int'(el_noise_pos_q));
  assign signal_norm = {el_signal_q, INDEX_W'(0)} << (SUM_W - 1 - int'(el_signal_pos_q));

  always_ff @(posedge clk) begin
    if (el_valid_q) begin
      en_noise_index_q  <= noise_norm[SUM_W+INDEX_W-2-:INDEX_W];
      en_signal_index_q <= signal_norm[SUM_W+INDEX_W-2-:INDEX_W];
      en_noise_pos_q    <= el_noise_pos_q;
      en_signal_pos_q   <= el_signal_pos_q;
    end
  end

  // STAGE 9: LOOK UP AND RATIO IN LOG2
  logic signed [DIFF_W-1:0] eg_diff_q;
  logic [LOG_W-1:0] noise_log;
  logic [LOG_W-1:0] signal_log;
  logic [FRAC_W-1:0] noise_frac;
  logic [FRAC_W-1:0] signal_frac;

  jh_demap_log_rom u_noise_log (
      .index(en_noise_index_q),
      .value(noise_frac)
  );

  jh_demap_log_rom u_signal_log (
      .index(en_signal_index_q),
      .value(signal_frac)
  );

  assign noise_log  = {1'b0, en_noise_pos_q, noise_frac};
  assign signal_log = {1'b0, en_signal_pos_q, signal_frac};

  always_ff @(posedge clk) begin
    if (en_valid_q) begin
      eg_diff_q <= signed'(DIFF_W'(signal_log) - DIFF_W'(noise_log));
    end
  end

  // STAGE 10: DECIBELS
  logic signed [PROD_W-1:0] ed_prod_q;

  always_ff @(posedge clk) begin
    if (eg_valid_q) begin
      ed_prod_q <= PROD_W'(eg_diff_q) * DB_SCALE;
    end
  end

  // STAGE 11: ROUND
  // Only the low bits of the rounded value can be set.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rounded = (ed_prod_q + DB_HALF) >>> DB_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_report_valid <= 1'b0;
    end else begin
      demap_report_valid <= valid_q[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (ed_valid_q) begin
      demap_report_end.ctx  <= ctx_q[STAGES-1];
      demap_report_end.esn0 <= signed'(rounded[DB_W-1:0]);
    end
  end

endmodule
