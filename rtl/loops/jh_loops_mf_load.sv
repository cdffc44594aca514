// Start state of the matched filter, computed from an acquisition result for every pipe.
module jh_loops_mf_load
  import jh_pkg::*;
  import jh_loops_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           acq_all_valid,
    // the filter starts from the position, phase and frequency fields alone
    // verilator lint_off UNUSEDSIGNAL
    input jh_acq_result_t acq_all_result,
    // verilator lint_on UNUSEDSIGNAL

    output logic                    load_mf_valid,
    output logic [       CTX_W-1:0] load_mf_ctx,
    output logic [            31:0] load_mf_theta,   // NCO phase at the first wideband sample
    output logic [            31:0] load_mf_step,    // NCO step per wideband sample
    output logic [SAMPLE_IDX_W-1:0] load_mf_first,   // index of the first wideband sample
    output logic [SAMPLE_IDX_W-1:0] load_mf_target,  // newest window sample of output 0
    output logic [  MF_FRAC_W-1:0] load_mf_frac     // position of output 0 inside its sample
);

  localparam int POS_W = 35;
  localparam int QUOT_W = 19;
  localparam logic [18:0] THIRD = 19'd174763;  // ceil(2^19 / 3), exact for quotients below 2^19
  localparam logic signed [25:0] STEP_RATIO = 26'sd12884902;  // 96 / 125 x 2^24
  localparam logic [SAMPLE_IDX_W:0] FIRST_OUTPUT = (SAMPLE_IDX_W + 1)'(2 * PREAMBLE_LEN - HOLD_HISTORY);
  localparam logic [SAMPLE_IDX_W-1:0] WINDOW_LEAD = SAMPLE_IDX_W'(MF_WINDOW_LEAD);
  localparam logic [SAMPLE_IDX_W-1:0] HISTORY = SAMPLE_IDX_W'(MF_HISTORY);

  typedef logic [POS_W-1:0] pos_t;

  // STAGE 1: OUTPUT 0 AND PREAMBLE POSITIONS
  logic [SAMPLE_IDX_W:0] first_output;
  logic valid_l1;
  logic [CTX_W-1:0] ctx_l1;
  logic [PHASE_W-1:0] phase_l1;
  logic signed [FREQ_W-1:0] freq_l1;
  pos_t output_pos_l1;  // output 0 at the acquired timing
  pos_t grid_pos_l1;  // output 0 at zero tau, from which the hold starts
  logic signed [SAMPLE_IDX_W+8:0] preamble_l1;  // preamble symbol 0 in 1/128 output sample

  assign first_output = (SAMPLE_IDX_W + 1)'(acq_all_result.start_index) + FIRST_OUTPUT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_l1 <= 1'b0;
    else valid_l1 <= acq_all_valid;
  end

  always_ff @(posedge clk) begin
    if (acq_all_valid) begin
      ctx_l1 <= acq_all_result.ctx;
      phase_l1 <= acq_all_result.phase;
      freq_l1 <= acq_all_result.freq;
      grid_pos_l1 <= (pos_t'(first_output) << 17) - (pos_t'(first_output) << 11) -
          (pos_t'(first_output) << 10);
      output_pos_l1 <= (pos_t'(first_output) << 17) - (pos_t'(first_output) << 11) -
          (pos_t'(first_output) << 10) + (pos_t'(acq_all_result.tau) << 10) -
          (pos_t'(acq_all_result.tau) << 4) - (pos_t'(acq_all_result.tau) << 3);
      preamble_l1 <= signed'({2'b00, acq_all_result.start_index, 7'd0}) +
          (SAMPLE_IDX_W + 9)'(acq_all_result.tau);
    end
  end

  // STAGE 2: FREQUENCY PRODUCTS
  logic valid_l2;
  logic [CTX_W-1:0] ctx_l2;
  logic [PHASE_W-1:0] phase_l2;
  logic signed [FREQ_W+25:0] step_l2;
  logic signed [FREQ_W+SAMPLE_IDX_W+8:0] preamble_phase_l2;
  pos_t output_pos_l2;
  logic [QUOT_W-1:0] grid_high_l2;
  logic [QUOT_W-1:0] output_high_l2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_l2 <= 1'b0;
    else valid_l2 <= valid_l1;
  end

  always_ff @(posedge clk) begin
    if (valid_l1) begin
      ctx_l2 <= ctx_l1;
      phase_l2 <= phase_l1;
      step_l2 <= (FREQ_W + 26)'(freq_l1) * (FREQ_W + 26)'(STEP_RATIO);
      preamble_phase_l2 <= (FREQ_W + SAMPLE_IDX_W + 9)'(freq_l1) *
          (FREQ_W + SAMPLE_IDX_W + 9)'(preamble_l1);
      output_pos_l2 <= output_pos_l1;
      grid_high_l2 <= QUOT_W'(grid_pos_l1 >> 15);
      output_high_l2 <= QUOT_W'(output_pos_l1 >> 15);
    end
  end

  // STAGE 3: SAMPLE NUMBERS
  // A sample number is the position over 98,304, taken as (position / 2^15) / 3.
  logic valid_l3;
  logic [CTX_W-1:0] ctx_l3;
  logic [31:0] step_l3;
  logic [31:0] theta_base_l3;
  pos_t output_pos_l3;
  logic [2*QUOT_W-1:0] grid_quot_l3;
  logic [2*QUOT_W-1:0] output_quot_l3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_l3 <= 1'b0;
    else valid_l3 <= valid_l2;
  end

  always_ff @(posedge clk) begin
    if (valid_l2) begin
      ctx_l3 <= ctx_l2;
      step_l3 <= unsigned'(32'((step_l2 + (FREQ_W + 26)'(1 << 23)) >>> 24));
      theta_base_l3 <= {phase_l2, 16'd0} - unsigned'(32'(preamble_phase_l2 >>> 7));
      output_pos_l3 <= output_pos_l2;
      grid_quot_l3 <= (2 * QUOT_W)'(grid_high_l2) * (2 * QUOT_W)'(THIRD);
      output_quot_l3 <= (2 * QUOT_W)'(output_high_l2) * (2 * QUOT_W)'(THIRD);
    end
  end

  // STAGE 4: FIRST SAMPLE AND OUTPUT 0 SAMPLE
  logic valid_l4;
  logic [CTX_W-1:0] ctx_l4;
  logic [31:0] step_l4;
  logic [31:0] theta_base_l4;
  pos_t output_pos_l4;
  logic [SAMPLE_IDX_W-1:0] first_l4;
  logic [QUOT_W-1:0] output_whole_l4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_l4 <= 1'b0;
    else valid_l4 <= valid_l3;
  end

  always_ff @(posedge clk) begin
    if (valid_l3) begin
      ctx_l4 <= ctx_l3;
      step_l4 <= step_l3;
      theta_base_l4 <= theta_base_l3;
      output_pos_l4 <= output_pos_l3;
      first_l4 <= SAMPLE_IDX_W'(grid_quot_l3 >> 19) - HISTORY;
      output_whole_l4 <= QUOT_W'(output_quot_l3 >> 19);
    end
  end

  // STAGE 5: FIRST SAMPLE PHASE PRODUCT, OUTPUT 0 BASE
  logic valid_l5;
  logic [CTX_W-1:0] ctx_l5;
  logic [31:0] step_l5;
  logic [31:0] theta_base_l5;
  logic [31:0] first_phase_l5;
  logic [SAMPLE_IDX_W-1:0] first_l5;
  logic [SAMPLE_IDX_W-1:0] output_whole_l5;
  logic [MF_FRAC_W-1:0] output_frac_l5;
  pos_t output_base;

  assign output_base = (pos_t'(output_whole_l4) << 16) + (pos_t'(output_whole_l4) << 15);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_l5 <= 1'b0;
    else valid_l5 <= valid_l4;
  end

  always_ff @(posedge clk) begin
    if (valid_l4) begin
      ctx_l5 <= ctx_l4;
      step_l5 <= step_l4;
      theta_base_l5 <= theta_base_l4;
      first_phase_l5 <= step_l4 * 32'(first_l4);
      first_l5 <= first_l4;
      output_whole_l5 <= SAMPLE_IDX_W'(output_whole_l4);
      output_frac_l5 <= MF_FRAC_W'(output_pos_l4 - output_base);
    end
  end

  // STAGE 6: LOAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_mf_valid <= 1'b0;
    else load_mf_valid <= valid_l5;
  end

  always_ff @(posedge clk) begin
    if (valid_l5) begin
      load_mf_ctx <= ctx_l5;
      load_mf_step <= step_l5;
      load_mf_theta <= theta_base_l5 + first_phase_l5;
      load_mf_first <= first_l5;
      load_mf_target <= output_whole_l5 + WINDOW_LEAD;
      load_mf_frac <= output_frac_l5;
    end
  end

endmodule
