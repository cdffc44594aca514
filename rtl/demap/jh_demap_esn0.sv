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

  // STAGE 1: SQUARES AND PRODUCT
  logic ea_valid_q;
  logic [CTX_W-1:0] ea_ctx_q;
  logic [SUM_W-1:0] ea_proj_sq_q;
  logic [SUM_W-1:0] ea_quad_sq_q;
  logic [SUM_W-1:0] ea_count_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_valid_q <= 1'b0;
    end else begin
      ea_valid_q <= end_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid) begin
      ea_ctx_q         <= end_ctx;
      ea_proj_sq_q     <= SUM_W'(end_proj_sum) * SUM_W'(end_proj_sum);
      ea_quad_sq_q     <= unsigned'(SUM_W'(end_quad_sum) * SUM_W'(end_quad_sum));
      ea_count_power_q <= SUM_W'(end_count) * SUM_W'(end_power_sum);
    end
  end

  // STAGE 2: SIGNAL AND NOISE TERMS
  logic eb_valid_q;
  logic [CTX_W-1:0] eb_ctx_q;
  logic [SUM_W-1:0] eb_signal_q;
  logic [SUM_W-1:0] eb_noise_q;
  logic [SUM_W-1:0] signal_sum;

  assign signal_sum = ea_proj_sq_q + ea_quad_sq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eb_valid_q <= 1'b0;
    end else begin
      eb_valid_q <= ea_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ea_valid_q) begin
      eb_ctx_q    <= ea_ctx_q;
      eb_signal_q <= signal_sum;
      eb_noise_q  <= (ea_count_power_q << 1) - signal_sum;
    end
  end

  function automatic logic [SUM_POS_W-1:0] leading_one(logic [SUM_W-1:0] value);
    leading_one = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) leading_one = SUM_POS_W'(unsigned'(i));
    end
  endfunction

  // STAGE 3: LEADING ONES
  logic e1_valid_q;
  logic [CTX_W-1:0] e1_ctx_q;
  logic [SUM_W-1:0] e1_noise_q;
  logic [SUM_W-1:0] e1_signal_q;
  logic [SUM_POS_W-1:0] e1_noise_pos_q;
  logic [SUM_POS_W-1:0] e1_signal_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= eb_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (eb_valid_q) begin
      e1_ctx_q        <= eb_ctx_q;
      e1_noise_q      <= eb_noise_q;
      e1_signal_q     <= eb_signal_q;
      e1_noise_pos_q  <= leading_one(eb_noise_q);
      e1_signal_pos_q <= leading_one(eb_signal_q);
    end
  end

  // STAGE 4: NORMALIZE AND LOOK UP
  logic e2_valid_q;
  logic [CTX_W-1:0] e2_ctx_q;
  logic [LOG_W-1:0] e2_noise_log_q;
  logic [LOG_W-1:0] e2_signal_log_q;
  // Only the bits under the leading one index the table.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W+INDEX_W-1:0] noise_norm;
  logic [SUM_W+INDEX_W-1:0] signal_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FRAC_W-1:0] noise_frac;
  logic [FRAC_W-1:0] signal_frac;

  // The leading one lands on the top bit, and the bits below it index the table.
  assign noise_norm  = {e1_noise_q, INDEX_W'(0)} << (SUM_W - 1 - int'(e1_noise_pos_q));
  assign signal_norm = {e1_signal_q, INDEX_W'(0)} << (SUM_W - 1 - int'(e1_signal_pos_q));

  jh_demap_log_rom u_noise_log (
      .index(noise_norm[SUM_W+INDEX_W-2-:INDEX_W]),
      .value(noise_frac)
  );

  jh_demap_log_rom u_signal_log (
      .index(signal_norm[SUM_W+INDEX_W-2-:INDEX_W]),
      .value(signal_frac)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e1_valid_q) begin
      e2_ctx_q        <= e1_ctx_q;
      e2_noise_log_q  <= {1'b0, e1_noise_pos_q, noise_frac};
      e2_signal_log_q <= {1'b0, e1_signal_pos_q, signal_frac};
    end
  end

  // STAGE 5: RATIO IN LOG2
  logic e3_valid_q;
  logic [CTX_W-1:0] e3_ctx_q;
  logic signed [DIFF_W-1:0] e3_diff_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_valid_q <= 1'b0;
    end else begin
      e3_valid_q <= e2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e2_valid_q) begin
      e3_ctx_q  <= e2_ctx_q;
      e3_diff_q <= signed'(DIFF_W'(e2_signal_log_q) - DIFF_W'(e2_noise_log_q));
    end
  end

  // STAGE 6: DECIBELS
  logic e4_valid_q;
  logic [CTX_W-1:0] e4_ctx_q;
  logic signed [PROD_W-1:0] e4_prod_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e4_valid_q <= 1'b0;
    end else begin
      e4_valid_q <= e3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e3_valid_q) begin
      e4_ctx_q  <= e3_ctx_q;
      e4_prod_q <= PROD_W'(e3_diff_q) * DB_SCALE;
    end
  end

  // STAGE 7: ROUND
  // Only the low bits of the rounded value can be set.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rounded = (e4_prod_q + DB_HALF) >>> DB_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_report_valid <= 1'b0;
    end else begin
      demap_report_valid <= e4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e4_valid_q) begin
      demap_report_end.ctx  <= e4_ctx_q;
      demap_report_end.esn0 <= signed'(rounded[DB_W-1:0]);
    end
  end

endmodule
