// Es/N0 in 1/16 dB from a burst's decision error energy and symbol count.
module jh_demap_esn0
  import jh_pkg::*;
#(
    parameter int SUM_W   = 36,
    parameter int COUNT_W = 13
) (
    input logic clk,
    input logic rst_n,

    input logic               end_valid,
    input logic [  CTX_W-1:0] end_ctx,
    input logic [  SUM_W-1:0] end_err_sum,
    input logic [COUNT_W-1:0] end_count,

    output logic          demap_report_valid,
    output jh_demap_end_t demap_report_end
);

  // Es is SYM_ONE squared (2^18), so Es/N0 = 2^18 x count / error sum and
  // the result is 160 log10(2) x (18 + log2(count) - log2(sum)).
  localparam int FRAC_W = 10;
  localparam int INDEX_W = 8;
  localparam int SUM_POS_W = $clog2(SUM_W);
  localparam int COUNT_POS_W = $clog2(COUNT_W);
  localparam int LOG_W = SUM_POS_W + FRAC_W + 1;
  localparam int DIFF_W = LOG_W + 2;
  localparam logic [DIFF_W-1:0] ES_LOG = DIFF_W'(18 << FRAC_W);
  localparam int DB_SCALE_W = 12;
  localparam int DB_SHIFT = FRAC_W + 6;
  localparam int PROD_W = DIFF_W + DB_SCALE_W + 1;
  localparam logic signed [PROD_W-1:0] DB_SCALE = 3083;  // 160 log10(2) x 2^6
  localparam logic signed [PROD_W-1:0] DB_HALF = 1 <<< (DB_SHIFT - 1);

  function automatic logic [SUM_POS_W-1:0] msb_sum(logic [SUM_W-1:0] value);
    msb_sum = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) msb_sum = SUM_POS_W'(unsigned'(i));
    end
  endfunction

  function automatic logic [COUNT_POS_W-1:0] msb_count(logic [COUNT_W-1:0] value);
    msb_count = '0;
    for (int i = 0; i < COUNT_W; i++) begin
      if (value[i]) msb_count = COUNT_POS_W'(unsigned'(i));
    end
  endfunction

  // STAGE 1: LEADING ONES
  logic e1_valid_q;
  logic [CTX_W-1:0] e1_ctx_q;
  logic [SUM_W-1:0] e1_sum_q;
  logic [COUNT_W-1:0] e1_count_q;
  logic [SUM_POS_W-1:0] e1_sum_pos_q;
  logic [COUNT_POS_W-1:0] e1_count_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= end_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid) begin
      e1_ctx_q       <= end_ctx;
      e1_sum_q       <= end_err_sum;
      e1_count_q     <= end_count;
      e1_sum_pos_q   <= msb_sum(end_err_sum);
      e1_count_pos_q <= msb_count(end_count);
    end
  end

  // STAGE 2: NORMALIZE AND LOOK UP
  logic e2_valid_q;
  logic [CTX_W-1:0] e2_ctx_q;
  logic [LOG_W-1:0] e2_sum_log_q;
  logic [LOG_W-1:0] e2_count_log_q;
  // Only the bits under the leading one index the table.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W+INDEX_W-1:0] sum_norm;
  logic [COUNT_W+INDEX_W-1:0] count_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FRAC_W-1:0] sum_frac;
  logic [FRAC_W-1:0] count_frac;

  // The leading one lands on the top bit, and the bits below it index the table.
  assign sum_norm   = {e1_sum_q, INDEX_W'(0)} << (SUM_W - 1 - int'(e1_sum_pos_q));
  assign count_norm = {e1_count_q, INDEX_W'(0)} << (COUNT_W - 1 - int'(e1_count_pos_q));

  jh_demap_log_rom u_sum_log (
      .index(sum_norm[SUM_W+INDEX_W-2-:INDEX_W]),
      .value(sum_frac)
  );

  jh_demap_log_rom u_count_log (
      .index(count_norm[COUNT_W+INDEX_W-2-:INDEX_W]),
      .value(count_frac)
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
      e2_ctx_q       <= e1_ctx_q;
      e2_sum_log_q   <= {1'b0, e1_sum_pos_q, sum_frac};
      e2_count_log_q <= LOG_W'({e1_count_pos_q, count_frac});
    end
  end

  // STAGE 3: RATIO IN LOG2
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
      e3_diff_q <= signed'(ES_LOG + DIFF_W'(e2_count_log_q) - DIFF_W'(e2_sum_log_q));
    end
  end

  // STAGE 4: DECIBELS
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

  // STAGE 5: ROUND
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
