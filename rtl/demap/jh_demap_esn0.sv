// Es/N0 in 1/16 dB from a burst's decision-directed signal and power sums.
module jh_demap_esn0
  import jh_pkg::*;
#(
    parameter int POWER_SUM_W = 36,
    parameter int PROJ_SUM_W  = 25,
    parameter int QUAD_SUM_W  = 26,
    parameter int COUNT_W     = 13
) (
    input logic clk,
    input logic rst_n,

    input logic                          end_valid,
    input logic        [      CTX_W-1:0] end_ctx,
    input logic        [POWER_SUM_W-1:0] end_power_sum,
    input logic        [ PROJ_SUM_W-1:0] end_proj_sum,
    input logic signed [ QUAD_SUM_W-1:0] end_quad_sum,
    input logic        [    COUNT_W-1:0] end_count,

    output logic          demap_report_valid,
    output jh_demap_end_t demap_report_end
);

  // Es/N0 is S / D with S = proj^2 + quad^2 and D = 2 N P - S, which a gain or phase error of
  // the symbols leaves unchanged.
  localparam int SUM_W = 2 * QUAD_SUM_W;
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
  localparam int STAGES = 8;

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
  logic ea_valid_q;
  logic eb_valid_q;
  logic ec_valid_q;
  logic el_valid_q;
  logic eg_valid_q;
  logic ed_valid_q;

  assign {ed_valid_q, eg_valid_q, el_valid_q, ec_valid_q, eb_valid_q, ea_valid_q, ep_valid_q,
          ei_valid_q} = valid_q;

  // STAGE 1: SUMS IN
  // The sums arrive with the last symbol's accumulation still in front of them, so they are
  // registered before the multipliers.
  logic [POWER_SUM_W-1:0] ei_power_sum_q;
  logic [PROJ_SUM_W-1:0] ei_proj_sum_q;
  logic signed [QUAD_SUM_W-1:0] ei_quad_sum_q;
  logic [COUNT_W-1:0] ei_count_q;

  always_ff @(posedge clk) begin
    if (end_valid) begin
      ei_power_sum_q <= end_power_sum;
      ei_proj_sum_q  <= end_proj_sum;
      ei_quad_sum_q  <= end_quad_sum;
      ei_count_q     <= end_count;
    end
  end

  // STAGE 2: PARTIAL PRODUCTS
  // Each square is split on its second operand into a high and a low part, and the power sum
  // into three parts, so that no stage holds a whole wide multiplier.
  localparam int PROJ_LO_W = PROJ_SUM_W / 2;
  localparam int QUAD_LO_W = QUAD_SUM_W / 2;
  localparam int POWER_PART_W = (POWER_SUM_W + 2) / 3;

  logic [SUM_W-1:0] ep_proj_hi_q;
  logic [SUM_W-1:0] ep_proj_lo_q;
  logic signed [SUM_W-1:0] ep_quad_hi_q;
  logic signed [SUM_W-1:0] ep_quad_lo_q;
  logic [SUM_W-1:0] ep_power_hi_q;
  logic [SUM_W-1:0] ep_power_mid_q;
  logic [SUM_W-1:0] ep_power_lo_q;

  always_ff @(posedge clk) begin
    if (ei_valid_q) begin
      ep_proj_hi_q   <= SUM_W'(ei_proj_sum_q) * SUM_W'(ei_proj_sum_q[PROJ_SUM_W-1:PROJ_LO_W]);
      ep_proj_lo_q   <= SUM_W'(ei_proj_sum_q) * SUM_W'(ei_proj_sum_q[PROJ_LO_W-1:0]);
      ep_quad_hi_q   <= SUM_W'(ei_quad_sum_q) * SUM_W'($signed(ei_quad_sum_q[QUAD_SUM_W-1:QUAD_LO_W]));
      ep_quad_lo_q   <= SUM_W'(ei_quad_sum_q) * SUM_W'($signed({1'b0, ei_quad_sum_q[QUAD_LO_W-1:0]}));
      ep_power_hi_q  <= SUM_W'(ei_count_q) * SUM_W'(ei_power_sum_q[POWER_SUM_W-1:2*POWER_PART_W]);
      ep_power_mid_q <= SUM_W'(ei_count_q) * SUM_W'(ei_power_sum_q[2*POWER_PART_W-1:POWER_PART_W]);
      ep_power_lo_q  <= SUM_W'(ei_count_q) * SUM_W'(ei_power_sum_q[POWER_PART_W-1:0]);
    end
  end

  // STAGE 3: SQUARES AND PRODUCT
  logic [SUM_W-1:0] ea_proj_sq_q;
  logic [SUM_W-1:0] ea_quad_sq_q;
  logic [SUM_W-2:0] ea_count_power_q;  // twice the product still fits the terms

  always_ff @(posedge clk) begin
    if (ep_valid_q) begin
      ea_proj_sq_q     <= (ep_proj_hi_q << PROJ_LO_W) + ep_proj_lo_q;
      ea_quad_sq_q     <= unsigned'((ep_quad_hi_q <<< QUAD_LO_W) + ep_quad_lo_q);
      ea_count_power_q <= (SUM_W - 1)'((ep_power_hi_q << (2 * POWER_PART_W))
          + (ep_power_mid_q << POWER_PART_W) + ep_power_lo_q);
    end
  end

  // STAGE 4: LOW HALVES OF THE SIGNAL AND NOISE TERMS
  // Both terms are 52-bit sums, too long for one carry chain in a cycle, so the low halves are
  // added first and their carries (a borrow of up to two for the noise) join the high halves in
  // the next stage.
  localparam int HALF_W = SUM_W / 2;

  logic [HALF_W:0] eb_signal_lo_q;
  logic signed [HALF_W+1:0] eb_noise_lo_q;
  logic [HALF_W-1:0] eb_proj_hi_q;
  logic [HALF_W-1:0] eb_quad_hi_q;
  logic [HALF_W-1:0] eb_twice_power_hi_q;

  always_ff @(posedge clk) begin
    if (ea_valid_q) begin
      eb_signal_lo_q <= (HALF_W + 1)'(ea_proj_sq_q[HALF_W-1:0])
          + (HALF_W + 1)'(ea_quad_sq_q[HALF_W-1:0]);
      eb_noise_lo_q <= signed'((HALF_W + 2)'({ea_count_power_q[HALF_W-2:0], 1'b0}))
          - signed'((HALF_W + 2)'(ea_proj_sq_q[HALF_W-1:0]))
          - signed'((HALF_W + 2)'(ea_quad_sq_q[HALF_W-1:0]));
      eb_proj_hi_q <= ea_proj_sq_q[SUM_W-1:HALF_W];
      eb_quad_hi_q <= ea_quad_sq_q[SUM_W-1:HALF_W];
      eb_twice_power_hi_q <= ea_count_power_q[SUM_W-2:HALF_W-1];
    end
  end

  // STAGE 5: SIGNAL AND NOISE TERMS
  logic [SUM_W-1:0] ec_signal_q;
  logic [SUM_W-1:0] ec_noise_q;

  always_ff @(posedge clk) begin
    if (eb_valid_q) begin
      ec_signal_q <= {eb_proj_hi_q + eb_quad_hi_q + HALF_W'(eb_signal_lo_q[HALF_W]),
                      eb_signal_lo_q[HALF_W-1:0]};
      ec_noise_q <= {eb_twice_power_hi_q - eb_proj_hi_q - eb_quad_hi_q
                         + unsigned'(HALF_W'(signed'(eb_noise_lo_q[HALF_W+1:HALF_W]))),
                     eb_noise_lo_q[HALF_W-1:0]};
    end
  end

  function automatic logic [SUM_POS_W-1:0] leading_one(logic [SUM_W-1:0] value);
    leading_one = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) leading_one = SUM_POS_W'(unsigned'(i));
    end
  endfunction

  // STAGE 6: LEADING ONES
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

  // STAGE 7: NORMALIZE, LOOK UP AND RATIO IN LOG2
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

  // STAGE 8: DECIBELS
  logic signed [PROD_W-1:0] ed_prod_q;

  always_ff @(posedge clk) begin
    if (eg_valid_q) begin
      ed_prod_q <= PROD_W'(eg_diff_q) * DB_SCALE;
    end
  end

  // STAGE 9: ROUND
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
