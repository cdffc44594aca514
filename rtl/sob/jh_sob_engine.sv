// Start-of-burst search engine of one pipe.
module jh_sob_engine
  import jh_pkg::*;
  import jh_sob_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [PIPE_W-1:0] pipe_id,

    input logic           select_sob_valid,
    input jh_sel_sample_t select_sob_sample,

    input logic                    plan_sob_arm_valid,
    input logic [      SLOT_W-1:0] plan_sob_arm_slot,
    input logic [SAMPLE_IDX_W-1:0] plan_sob_arm_last_step,
    input logic                    plan_sob_release_valid,
    input logic [      SLOT_W-1:0] plan_sob_release_slot,

    input jh_cfg_sob_t host_sob_cfg,

    output logic        sob_acq_valid,
    output jh_sob_acq_t sob_acq_sums,
    input  logic        acq_sob_ready,
    output logic        sob_all_outcome_valid,
    output jh_outcome_t sob_all_outcome
);

  // Simulation builds one copy of the engine for all pipes.
  /*verilator no_inline_module*/

  localparam int DFT_LATENCY = 6;
  localparam int PEAK_LATENCY = 7;
  localparam int CARRY = DFT_LATENCY + PEAK_LATENCY;
  localparam int WINDOW_LATENCY = 3;
  localparam int SEG_LATENCY = 5;
  localparam int DECIDE_LATENCY = 6;
  localparam int RECORD_LATENCY = 3;  // best metric and pending record after the decision
  localparam int STEP_LATENCY = WINDOW_LATENCY + SEG_LATENCY + CARRY + DECIDE_LATENCY + RECORD_LATENCY;

  // WINDOW
  logic window_valid;
  sob_meta_t window_meta;
  sob_x_t window_samples[WINDOW_LEN][2];

  jh_sob_window u_window (
      .clk                (clk),
      .rst_n              (rst_n),
      .select_sob_valid   (select_sob_valid),
      .select_sob_sample  (select_sob_sample),
      .window_corr_valid  (window_valid),
      .window_corr_meta   (window_meta),
      .window_corr_samples(window_samples)
  );

  // SEGMENTS
  logic seg_valid;
  sob_meta_t seg_meta;
  sob_seg_t [NUM_HYP-1:0][NUM_SEGMENTS-1:0] seg_sums;
  logic seg_acq_valid;
  logic [TAG_W-1:0] seg_acq_tag;
  sob_hyp_sums_t seg_acq_sums;

  jh_sob_seg u_seg (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_sob_preamble (host_sob_cfg.preamble),
      .window_seg_valid  (window_valid),
      .window_seg_meta   (window_meta),
      .window_seg_samples(window_samples),
      .seg_dft_valid     (seg_valid),
      .seg_dft_meta      (seg_meta),
      .seg_dft_sums      (seg_sums),
      .seg_acq_valid     (seg_acq_valid),
      .seg_acq_tag       (seg_acq_tag),
      .seg_acq_sums      (seg_acq_sums)
  );

  // FREQUENCY CELLS
  sob_cell_t [NUM_CELLS-1:0] cells;

  for (genvar hypothesis = 0; hypothesis < NUM_HYP; hypothesis++) begin : g_dft
    jh_sob_dft u_dft (
        .clk           (clk),
        .rst_n         (rst_n),
        .seg_dft_valid (seg_valid),
        .seg_dft_sums  (seg_sums[hypothesis]),
        .dft_peak_cells(cells[CELLS_PER_HYP*hypothesis+:CELLS_PER_HYP])
    );
  end

  // STEP RECORD CARRIED PAST THE DFT AND PEAK
  logic [CARRY:1] carry_valid_q;
  sob_meta_t carry_meta_q[CARRY+1];

  assign carry_meta_q[0] = seg_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid_q <= '0;
    end else begin
      carry_valid_q <= {carry_valid_q[CARRY-1:1], seg_valid};
    end
  end

  for (genvar stage = 1; stage <= CARRY; stage++) begin : g_carry
    logic enable;
    if (stage == 1) begin : g_first
      assign enable = seg_valid;
    end else begin : g_later
      assign enable = carry_valid_q[stage-1];
    end
    always_ff @(posedge clk) begin
      if (enable) begin
        carry_meta_q[stage] <= carry_meta_q[stage-1];
      end
    end
  end

  // PEAK AND METRIC
  logic [POWER_W-1:0] peak_power;
  logic [CELL_POS_W-1:0] peak_position;
  logic [DB_W-1:0] metric_value;

  jh_sob_peak u_peak (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dft_peak_valid      (carry_valid_q[DFT_LATENCY]),
      .dft_peak_cells      (cells),
      .peak_decide_power   (peak_power),
      .peak_decide_position(peak_position)
  );

  jh_sob_metric u_metric (
      .clk                (clk),
      .rst_n              (rst_n),
      .peak_metric_valid  (carry_valid_q[CARRY]),
      .peak_metric_power  (peak_power),
      .peak_metric_energy (carry_meta_q[CARRY].energy),
      .metric_decide_value(metric_value)
  );

  // DECISION
  jh_sob_decide u_decide (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_id                (pipe_id),
      .host_sob_threshold_low (host_sob_cfg.threshold_low),
      .host_sob_threshold_high(host_sob_cfg.threshold_high),
      .host_sob_search_steps  (host_sob_cfg.search_steps),
      .plan_sob_arm_valid     (plan_sob_arm_valid),
      .plan_sob_arm_slot      (plan_sob_arm_slot),
      .plan_sob_arm_last_step (plan_sob_arm_last_step),
      .plan_sob_release_valid (plan_sob_release_valid),
      .plan_sob_release_slot  (plan_sob_release_slot),
      .peak_decide_valid      (carry_valid_q[CARRY]),
      .peak_decide_meta       (carry_meta_q[CARRY]),
      .peak_decide_power      (peak_power),
      .peak_decide_position   (peak_position),
      .metric_decide_value    (metric_value),
      .seg_acq_valid          (seg_acq_valid),
      .seg_acq_tag            (seg_acq_tag),
      .seg_acq_sums           (seg_acq_sums),
      .sob_all_outcome_valid  (sob_all_outcome_valid),
      .sob_all_outcome        (sob_all_outcome),
      .sob_acq_valid          (sob_acq_valid),
      .sob_acq_sums           (sob_acq_sums),
      .acq_sob_ready          (acq_sob_ready)
  );

endmodule
