// Start state of the matched filter, computed from an acquisition result for every pipe.
module jh_loops_mf_load
  import jh_pkg::*;
  import jh_loops_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 plan_all_arm_valid,
    input logic     [CTX_W-1:0] plan_all_arm_ctx,
    input logic     [      3:0] plan_all_arm_open_low,  // open tick mod 16
    input jh_rate_e             plan_all_arm_rate,

    input logic           acq_all_valid,
    // the filter starts from the position, phase and frequency fields alone
    // verilator lint_off UNUSEDSIGNAL
    input jh_acq_result_t acq_all_result,
    // verilator lint_on UNUSEDSIGNAL

    output logic                    load_mf_valid,
    output logic [       CTX_W-1:0] load_mf_ctx,
    output logic [            31:0] load_mf_theta,   // NCO phase at the first wideband sample, a cycle later
    output logic [            31:0] load_mf_step,    // NCO step per wideband sample
    output logic [SAMPLE_IDX_W-1:0] load_mf_first,   // index of the first wideband sample
    output logic [SAMPLE_IDX_W-1:0] load_mf_target,  // newest window sample of output 0
    output logic [  MF_FRAC_W-1:0] load_mf_frac     // position of output 0 inside its sample
);

  localparam int POS_W = 35;
  localparam int QUOT_W = 19;
  localparam logic [18:0] THIRD = 19'd174763;  // ceil(2^19 / 3), exact for quotients below 2^19
  // 96 / 125 x 2^24 = 12,884,902, applied as three bytes to keep each product short
  localparam logic [7:0] STEP_HIGH = 8'd196;
  localparam logic [7:0] STEP_MID = 8'd155;
  localparam logic [7:0] STEP_LOW = 8'd166;
  localparam logic [SAMPLE_IDX_W:0] FIRST_OUTPUT = (SAMPLE_IDX_W + 1)'(2 * PREAMBLE_LEN - HOLD_HISTORY);
  localparam logic [SAMPLE_IDX_W-1:0] WINDOW_LEAD = SAMPLE_IDX_W'(MF_WINDOW_LEAD);
  localparam logic [SAMPLE_IDX_W-1:0] HISTORY = SAMPLE_IDX_W'(MF_HISTORY);

  localparam int GRID_W = 10;
  // 2^24 / 768 = 21,845 = 85 x 257, applied after dropping 10 bits
  localparam logic [6:0] TWELFTH_BYTE = 7'd85;
  localparam logic [GRID_W:0] GRID_FULL_RATE = (GRID_W + 1)'(24);
  localparam logic [GRID_W:0] GRID_DECIMATED = (GRID_W + 1)'(792);

  typedef logic [POS_W-1:0] pos_t;

  // WIDEBAND GRID OFFSET
  // Select's RRC output n lies at wideband position n x 125 / 96 + phi, where phi in 1/768
  // sample is 48 (open mod 16) + 24 at 16 Msym/s and (48 (open mod 16) + 792) / D below. It
  // is kept per context from the arm, which always comes before the acquisition result.
  logic [NUM_CTX-1:0][GRID_W-1:0] grid_q;
  logic [GRID_W:0] grid_sum;

  assign grid_sum = (GRID_W + 1)'({plan_all_arm_open_low, 5'd0}) +
      (GRID_W + 1)'({plan_all_arm_open_low, 4'd0}) +
      ((plan_all_arm_rate == RATE_16M) ? GRID_FULL_RATE : GRID_DECIMATED);

  always_ff @(posedge clk) begin
    if (plan_all_arm_valid) begin
      grid_q[plan_all_arm_ctx] <= GRID_W'(grid_sum >> (2'd3 - 2'(plan_all_arm_rate)));
    end
  end

  // VALID AND CONTEXT
  localparam int STAGES = 6;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][CTX_W-1:0] ctx_q;

  jh_tag_shift #(
      .STAGES(STAGES),
      .TAG_W (CTX_W)
  ) u_tag_shift (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (acq_all_valid),
      .in_tag     (acq_all_result.ctx),
      .flush      (1'b0),
      .stage_valid(valid_q),
      .stage_tag  (ctx_q)
  );

  logic valid_l1;
  logic valid_l2;
  logic valid_l3;
  logic valid_l4;
  logic valid_l5;

  assign {load_mf_valid, valid_l5, valid_l4, valid_l3, valid_l2, valid_l1} = valid_q;
  assign load_mf_ctx = ctx_q[STAGES-1];

  // STAGE 1: OUTPUT 0 AND PREAMBLE POSITIONS
  logic [SAMPLE_IDX_W:0] first_output;
  logic [PHASE_W-1:0] phase_l1;
  logic signed [FREQ_W-1:0] freq_l1;
  pos_t output_pos_l1;  // output 0 at the acquired timing
  pos_t grid_pos_l1;  // output 0 at zero tau and phi, from which the hold starts
  logic [GRID_W-1:0] phi_l1;
  logic signed [SAMPLE_IDX_W+8:0] preamble_l1;  // preamble symbol 0 in 1/128 output sample

  assign first_output = (SAMPLE_IDX_W + 1)'(acq_all_result.start_index) + FIRST_OUTPUT;

  always_ff @(posedge clk) begin
    if (acq_all_valid) begin
      phase_l1 <= acq_all_result.phase;
      freq_l1 <= acq_all_result.freq;
      grid_pos_l1 <= (pos_t'(first_output) << 17) - (pos_t'(first_output) << 11) -
          (pos_t'(first_output) << 10);
      output_pos_l1 <= (pos_t'(first_output) << 17) - (pos_t'(first_output) << 11) -
          (pos_t'(first_output) << 10) + (pos_t'(acq_all_result.tau) << 10) -
          (pos_t'(acq_all_result.tau) << 4) - (pos_t'(acq_all_result.tau) << 3) +
          (pos_t'(grid_q[acq_all_result.ctx]) << 7);
      phi_l1 <= grid_q[acq_all_result.ctx];
      preamble_l1 <= signed'({2'b00, acq_all_result.start_index, 7'd0}) +
          (SAMPLE_IDX_W + 9)'(acq_all_result.tau);
    end
  end

  // STAGE 2: FREQUENCY PRODUCTS
  logic [PHASE_W-1:0] phase_l2;
  logic signed [FREQ_W+8:0] step_high_l2;
  logic signed [FREQ_W+8:0] step_mid_l2;
  logic signed [FREQ_W+8:0] step_low_l2;
  // Only bits 38:7 of freq times the preamble position reach the phase, so the partial
  // products are kept modulo 2^39.
  logic [25:0] preamble_high_l2;  // freq times preamble bits 24:13
  logic [38:0] preamble_mid_l2;  // freq times preamble bits 12:6
  logic [38:0] preamble_low_l2;  // freq times preamble bits 5:0
  pos_t output_pos_l2;
  logic [QUOT_W-1:0] grid_high_l2;
  logic [QUOT_W-1:0] output_high_l2;
  logic [GRID_W-1:0] phi_l2;

  always_ff @(posedge clk) begin
    if (valid_l1) begin
      phase_l2 <= phase_l1;
      step_high_l2 <= (FREQ_W + 9)'(freq_l1) * (FREQ_W + 9)'(signed'({1'b0, STEP_HIGH}));
      step_mid_l2 <= (FREQ_W + 9)'(freq_l1) * (FREQ_W + 9)'(signed'({1'b0, STEP_MID}));
      step_low_l2 <= (FREQ_W + 9)'(freq_l1) * (FREQ_W + 9)'(signed'({1'b0, STEP_LOW}));
      preamble_high_l2 <= unsigned'(26'((FREQ_W + 12)'(freq_l1) *
          (FREQ_W + 12)'(signed'(preamble_l1[SAMPLE_IDX_W+8:13]))));
      preamble_mid_l2 <= unsigned'(39'((FREQ_W + 8)'(freq_l1) *
          (FREQ_W + 8)'(signed'({1'b0, preamble_l1[12:6]}))) << 6);
      preamble_low_l2 <= unsigned'((FREQ_W + 7)'(freq_l1) *
          (FREQ_W + 7)'(signed'({1'b0, preamble_l1[5:0]})));
      output_pos_l2 <= output_pos_l1;
      grid_high_l2 <= QUOT_W'(grid_pos_l1 >> 15);
      output_high_l2 <= QUOT_W'(output_pos_l1 >> 15);
      phi_l2 <= phi_l1;
    end
  end

  // STAGE 3: SAMPLE NUMBERS
  // A sample number is the position over 98,304, taken as (position / 2^15) / 3.
  logic [31:0] step_l3;
  logic [PHASE_W-1:0] phase_l3;
  logic [31:0] preamble_turn_l3;  // freq times (start_index + tau / 128)
  pos_t output_pos_l3;
  logic [2*QUOT_W-1:0] grid_quot_l3;
  logic [2*QUOT_W-1:0] output_quot_l3;
  logic [GRID_W-1:0] phi_l3;

  always_ff @(posedge clk) begin
    if (valid_l2) begin
      step_l3 <= unsigned'(32'((((FREQ_W + 27)'(step_high_l2) <<< 16) +
          ((FREQ_W + 27)'(step_mid_l2) <<< 8) + (FREQ_W + 27)'(step_low_l2) +
          (FREQ_W + 27)'(1 << 23)) >>> 24));
      phase_l3 <= phase_l2;
      preamble_turn_l3 <= 32'(({preamble_high_l2, 13'd0} + preamble_mid_l2 + preamble_low_l2) >> 7);
      output_pos_l3 <= output_pos_l2;
      grid_quot_l3 <= (2 * QUOT_W)'(grid_high_l2) * (2 * QUOT_W)'(THIRD);
      output_quot_l3 <= (2 * QUOT_W)'(output_high_l2) * (2 * QUOT_W)'(THIRD);
      phi_l3 <= phi_l2;
    end
  end

  // STAGE 4: FIRST SAMPLE AND OUTPUT 0 SAMPLE
  logic [31:0] step_l4;
  logic [31:0] theta_base_l4;
  pos_t output_pos_l4;
  logic [SAMPLE_IDX_W-1:0] first_l4;
  logic [QUOT_W-1:0] output_whole_l4;
  // NCO step times phi in 1/768 sample, from the high and low five bits of phi
  logic signed [FREQ_W+5:0] grid_high_l4;
  logic signed [FREQ_W+5:0] grid_low_l4;

  always_ff @(posedge clk) begin
    if (valid_l3) begin
      step_l4 <= step_l3;
      theta_base_l4 <= {phase_l3, 16'd0} - preamble_turn_l3;
      output_pos_l4 <= output_pos_l3;
      first_l4 <= SAMPLE_IDX_W'(grid_quot_l3 >> 19) - HISTORY;
      output_whole_l4 <= QUOT_W'(output_quot_l3 >> 19);
      grid_high_l4 <= (FREQ_W + 6)'(signed'(step_l3)) * (FREQ_W + 6)'(signed'({1'b0, phi_l3[9:5]}));
      grid_low_l4 <= (FREQ_W + 6)'(signed'(step_l3)) * (FREQ_W + 6)'(signed'({1'b0, phi_l3[4:0]}));
    end
  end

  // STAGE 5: FIRST SAMPLE PHASE PRODUCT, OUTPUT 0 BASE, GRID PHASE
  logic [31:0] step_l5;
  logic [31:0] theta_base_l5;
  logic [31:0] first_phase_l5;
  logic [SAMPLE_IDX_W-1:0] first_l5;
  logic [SAMPLE_IDX_W-1:0] output_whole_l5;
  logic [MF_FRAC_W-1:0] output_frac_l5;
  logic signed [FREQ_W+GRID_W:0] grid_phase_l5;
  pos_t output_base;

  assign output_base = (pos_t'(output_whole_l4) << 16) + (pos_t'(output_whole_l4) << 15);

  always_ff @(posedge clk) begin
    if (valid_l4) begin
      step_l5 <= step_l4;
      theta_base_l5 <= theta_base_l4;
      first_phase_l5 <= step_l4 * 32'(first_l4);
      first_l5 <= first_l4;
      output_whole_l5 <= SAMPLE_IDX_W'(output_whole_l4);
      output_frac_l5 <= MF_FRAC_W'(output_pos_l4 - output_base);
      grid_phase_l5 <= ((FREQ_W + GRID_W + 1)'(grid_high_l4) <<< 5) + (FREQ_W + GRID_W + 1)'(grid_low_l4);
    end
  end

  // STAGE 6: LOAD, GRID PHASE OVER 768
  logic [31:0] theta_sum_l6;  // phase before the grid correction
  logic signed [FREQ_W+8:0] grid_byte_l6;  // grid phase over 2^10 times 85
  logic signed [FREQ_W:0] grid_short;

  assign grid_short = (FREQ_W + 1)'(grid_phase_l5 >>> 10);

  always_ff @(posedge clk) begin
    if (valid_l5) begin
      load_mf_step <= step_l5;
      load_mf_first <= first_l5;
      load_mf_target <= output_whole_l5 + WINDOW_LEAD;
      load_mf_frac <= output_frac_l5;
      theta_sum_l6 <= theta_base_l5 + first_phase_l5;
      grid_byte_l6 <= (FREQ_W + 9)'(grid_short) * (FREQ_W + 9)'(signed'({1'b0, TWELFTH_BYTE}));
    end
  end

  // STAGE 7: PHASE
  // The phase leaves a cycle after the other fields, which the filter takes into account.
  logic signed [FREQ_W+GRID_W+6:0] grid_turn;  // grid phase over 768, 14 extra bits

  assign grid_turn = ((FREQ_W + GRID_W + 7)'(grid_byte_l6) <<< 8) + (FREQ_W + GRID_W + 7)'(grid_byte_l6);

  always_ff @(posedge clk) begin
    if (load_mf_valid) load_mf_theta <= theta_sum_l6 - unsigned'(32'(grid_turn >>> 14));
  end

endmodule
