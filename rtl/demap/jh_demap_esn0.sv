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

  // Es/N0 is S / D with S = |sum y D*|^2 and D = sum |D|^2 sum |y|^2 - S, which a gain or phase
  // error of the symbols leaves unchanged. Both terms are exact 78-bit integers, and D is never
  // negative.
  localparam int SUM_W = 78;
  localparam int HALF_W = SUM_W / 2;
  localparam int PART_W = 13;  // each square and the power product in three partial products
  localparam int PARTS_W = 3 * PART_W;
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
  localparam int STAGES = 7;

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
  logic eb_valid_q;
  logic ec_valid_q;
  logic el_valid_q;
  logic eg_valid_q;
  logic ed_valid_q;

  assign {ed_valid_q, eg_valid_q, el_valid_q, ec_valid_q, eb_valid_q, ep_valid_q, ei_valid_q} =
      valid_q;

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
  // Each square and the power product is split on its second operand into three parts of
  // PART_W bits, so that no stage holds a whole wide multiplier. The top part of the signed
  // imaginary sum is signed, the others are not, and every partial product is kept in two's
  // complement at the full width with its shift applied.
  logic [PARTS_W-1:0] real_parts;
  logic [PARTS_W-1:0] imag_parts;
  logic [PARTS_W-1:0] power_parts;
  logic [2:0][REAL_SUM_W+PART_W-1:0] real_prod;
  logic [2:0][WEIGHT_SUM_W+PART_W-1:0] power_prod;
  logic signed [IMAG_SUM_W+PART_W:0] imag_prod[3];
  logic [2:0][SUM_W-1:0] ep_real_q;
  logic [2:0][SUM_W-1:0] ep_imag_q;
  logic [2:0][SUM_W-1:0] ep_power_q;

  assign real_parts  = PARTS_W'(ei_real_sum_q);
  assign imag_parts  = unsigned'(PARTS_W'(ei_imag_sum_q));
  assign power_parts = PARTS_W'(ei_power_sum_q);

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      real_prod[k]  = ei_real_sum_q * real_parts[PART_W*k+:PART_W];
      power_prod[k] = ei_weight_sum_q * power_parts[PART_W*k+:PART_W];
    end
    imag_prod[0] = ei_imag_sum_q * signed'({1'b0, imag_parts[PART_W-1:0]});
    imag_prod[1] = ei_imag_sum_q * signed'({1'b0, imag_parts[2*PART_W-1:PART_W]});
    imag_prod[2] = ei_imag_sum_q * signed'(imag_parts[PARTS_W-1:2*PART_W]);
  end

  always_ff @(posedge clk) begin
    if (ei_valid_q) begin
      for (int k = 0; k < 3; k++) begin
        ep_real_q[k]  <= SUM_W'(real_prod[k]) << (PART_W * k);
        ep_power_q[k] <= SUM_W'(power_prod[k]) << (PART_W * k);
        ep_imag_q[k]  <= unsigned'(SUM_W'(imag_prod[k])) << (PART_W * k);
      end
    end
  end

  // STAGE 3: HALVES OF THE SIGNAL AND NOISE TERMS
  // The terms are sums of the partial products, too long for one carry chain in a cycle, so the
  // low and high halves are added apart, and the carries of the low halves (a borrow for the
  // noise) join the high halves in the next stage.
  logic [HALF_W+2:0] eb_signal_lo_q;
  logic signed [HALF_W+3:0] eb_noise_lo_q;
  logic [HALF_W-1:0] eb_signal_hi_q;
  logic [HALF_W-1:0] eb_power_hi_q;

  always_ff @(posedge clk) begin
    if (ep_valid_q) begin
      eb_signal_lo_q <= (HALF_W + 3)'(ep_real_q[0][HALF_W-1:0])
          + (HALF_W + 3)'(ep_real_q[1][HALF_W-1:0]) + (HALF_W + 3)'(ep_real_q[2][HALF_W-1:0])
          + (HALF_W + 3)'(ep_imag_q[0][HALF_W-1:0]) + (HALF_W + 3)'(ep_imag_q[1][HALF_W-1:0])
          + (HALF_W + 3)'(ep_imag_q[2][HALF_W-1:0]);
      eb_noise_lo_q <= signed'((HALF_W + 4)'(ep_power_q[0][HALF_W-1:0])
          + (HALF_W + 4)'(ep_power_q[1][HALF_W-1:0]) + (HALF_W + 4)'(ep_power_q[2][HALF_W-1:0])
          - (HALF_W + 4)'(ep_real_q[0][HALF_W-1:0]) - (HALF_W + 4)'(ep_real_q[1][HALF_W-1:0])
          - (HALF_W + 4)'(ep_real_q[2][HALF_W-1:0]) - (HALF_W + 4)'(ep_imag_q[0][HALF_W-1:0])
          - (HALF_W + 4)'(ep_imag_q[1][HALF_W-1:0]) - (HALF_W + 4)'(ep_imag_q[2][HALF_W-1:0]));
      eb_signal_hi_q <= ep_real_q[0][SUM_W-1:HALF_W] + ep_real_q[1][SUM_W-1:HALF_W]
          + ep_real_q[2][SUM_W-1:HALF_W] + ep_imag_q[0][SUM_W-1:HALF_W]
          + ep_imag_q[1][SUM_W-1:HALF_W] + ep_imag_q[2][SUM_W-1:HALF_W];
      eb_power_hi_q <= ep_power_q[0][SUM_W-1:HALF_W] + ep_power_q[1][SUM_W-1:HALF_W]
          + ep_power_q[2][SUM_W-1:HALF_W];
    end
  end

  // STAGE 4: SIGNAL AND NOISE TERMS
  logic [SUM_W-1:0] ec_signal_q;
  logic [SUM_W-1:0] ec_noise_q;

  always_ff @(posedge clk) begin
    if (eb_valid_q) begin
      ec_signal_q <= {eb_signal_hi_q + HALF_W'(eb_signal_lo_q[HALF_W+2:HALF_W]),
                      eb_signal_lo_q[HALF_W-1:0]};
      ec_noise_q <= {eb_power_hi_q - eb_signal_hi_q
                         + unsigned'(HALF_W'(signed'(eb_noise_lo_q[HALF_W+3:HALF_W]))),
                     eb_noise_lo_q[HALF_W-1:0]};
    end
  end

  function automatic logic [SUM_POS_W-1:0] leading_one(logic [SUM_W-1:0] value);
    leading_one = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) leading_one = SUM_POS_W'(unsigned'(i));
    end
  endfunction

  // STAGE 5: LEADING ONES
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

  // STAGE 6: NORMALIZE, LOOK UP AND RATIO IN LOG2
  logic signed [DIFF_W-1:0] eg_diff_q;
  logic [LOG_W-1:0] noise_log;
  logic [LOG_W-1:0] signal_log;
  // Only the bits under the leading one index the table.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W+INDEX_W-1:0] noise_norm;
  logic [SUM_W+INDEX_W-1:0] signal_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FRAC_W-1:0] noise_frac;
  logic [FRAC_W-1:0] signal_frac;

  // The leading one lands on the top bit, and the bits below it index the table.
  assign noise_norm  = {el_noise_q, INDEX_W'(0)} << (SUM_W - 1 - int'(el_noise_pos_q));
  assign signal_norm = {el_signal_q, INDEX_W'(0)} << (SUM_W - 1 - int'(el_signal_pos_q));

  jh_demap_log_rom u_noise_log (
      .index(noise_norm[SUM_W+INDEX_W-2-:INDEX_W]),
      .value(noise_frac)
  );

  jh_demap_log_rom u_signal_log (
      .index(signal_norm[SUM_W+INDEX_W-2-:INDEX_W]),
      .value(signal_frac)
  );

  assign noise_log  = {1'b0, el_noise_pos_q, noise_frac};
  assign signal_log = {1'b0, el_signal_pos_q, signal_frac};

  always_ff @(posedge clk) begin
    if (el_valid_q) begin
      eg_diff_q <= signed'(DIFF_W'(signal_log) - DIFF_W'(noise_log));
    end
  end

  // STAGE 7: DECIBELS
  logic signed [PROD_W-1:0] ed_prod_q;

  always_ff @(posedge clk) begin
    if (eg_valid_q) begin
      ed_prod_q <= PROD_W'(eg_diff_q) * DB_SCALE;
    end
  end

  // STAGE 8: ROUND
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
