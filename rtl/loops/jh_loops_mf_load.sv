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
  localparam int STAGES = 7;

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
  logic valid_p;
  logic valid_l2;
  logic valid_l3;
  logic valid_l4;
  logic valid_l5;

  assign {load_mf_valid, valid_l5, valid_l4, valid_l3, valid_l2, valid_p, valid_l1} = valid_q;
  assign load_mf_ctx = ctx_q[STAGES-1];

  // STAGE 1: OUTPUT 0 AND PREAMBLE POSITIONS
  // The acquired timing's share of output 0's position is added a stage later.
  logic [SAMPLE_IDX_W:0] first_output;
  logic [PHASE_W-1:0] phase_l1;
  (* keep *) logic signed [FREQ_W-1:0] freq_step_l1;  // copy for the step products
  (* keep *) logic signed [FREQ_W-1:0] freq_preamble_l1;  // copy for the preamble products
  pos_t grid_pos_l1;  // output 0 at zero tau and phi, from which the hold starts
  pos_t timing_pos_l1;  // tau and phi share of output 0's position
  logic [GRID_W-1:0] phi_l1;
  logic signed [SAMPLE_IDX_W+8:0] preamble_l1;  // preamble symbol 0 in 1/128 output sample

  assign first_output = (SAMPLE_IDX_W + 1)'(acq_all_result.start_index) + FIRST_OUTPUT;

  always_ff @(posedge clk) begin
    if (acq_all_valid) begin
      phase_l1 <= acq_all_result.phase;
      freq_step_l1 <= acq_all_result.freq;
      freq_preamble_l1 <= acq_all_result.freq;
      grid_pos_l1 <= (pos_t'(first_output) << 17) - (pos_t'(first_output) << 11) -
          (pos_t'(first_output) << 10);
      timing_pos_l1 <= (pos_t'(acq_all_result.tau) << 10) - (pos_t'(acq_all_result.tau) << 4) -
          (pos_t'(acq_all_result.tau) << 3) + (pos_t'(grid_q[acq_all_result.ctx]) << 7);
      phi_l1 <= grid_q[acq_all_result.ctx];
      preamble_l1 <= signed'({2'b00, acq_all_result.start_index, 7'd0}) +
          (SAMPLE_IDX_W + 9)'(acq_all_result.tau);
    end
  end

  // STAGE P: PARTIAL PRODUCTS OF THE FREQUENCY
  // Each product of the frequency is split on its short operand, a constant nibble or a few
  // position bits, so that no stage holds more than a short adder tree of 40-bit words.
  localparam int PART_W = FREQ_W + 8;

  typedef logic signed [PART_W-1:0] part_t;

  // Products by a few bits are written as shifts and adds, because synthesis builds a full-width
  // multiplier for the widened operands.
  function automatic part_t times(logic signed [FREQ_W-1:0] value, logic [6:0] factor);
    part_t sum;
    sum = '0;
    for (int i = 0; i < 7; i++) if (factor[i]) sum = sum + (part_t'(value) <<< i);
    return sum;
  endfunction

  function automatic part_t times_signed(logic signed [FREQ_W-1:0] value,
                                         logic signed [5:0] factor);
    part_t sum;
    sum = '0;
    if (factor[5]) sum = -(part_t'(value) <<< 5);
    for (int i = 0; i < 5; i++) if (factor[i]) sum = sum + (part_t'(value) <<< i);
    return sum;
  endfunction

  logic [PHASE_W-1:0] phase_p;
  part_t [2:0][1:0] step_part_p;  // high, mid, low byte of 96 / 125, by nibble
  part_t [2:0][1:0] preamble_part_p;  // preamble bits 24:19 and 18:13, 12:9 and 8:6, 5:3 and 2:0
  pos_t output_pos_p;
  pos_t grid_pos_p;
  logic [GRID_W-1:0] phi_p;

  always_ff @(posedge clk) begin
    if (valid_l1) begin
      phase_p <= phase_l1;
      step_part_p[2][1] <= times(freq_step_l1, 7'(STEP_HIGH[7:4]));
      step_part_p[2][0] <= times(freq_step_l1, 7'(STEP_HIGH[3:0]));
      step_part_p[1][1] <= times(freq_step_l1, 7'(STEP_MID[7:4]));
      step_part_p[1][0] <= times(freq_step_l1, 7'(STEP_MID[3:0]));
      step_part_p[0][1] <= times(freq_step_l1, 7'(STEP_LOW[7:4]));
      step_part_p[0][0] <= times(freq_step_l1, 7'(STEP_LOW[3:0]));
      preamble_part_p[2][1] <= times_signed(freq_preamble_l1, signed'(preamble_l1[SAMPLE_IDX_W+8:19]));
      preamble_part_p[2][0] <= times(freq_preamble_l1, 7'(preamble_l1[18:13]));
      preamble_part_p[1][1] <= times(freq_preamble_l1, 7'(preamble_l1[12:9]));
      preamble_part_p[1][0] <= times(freq_preamble_l1, 7'(preamble_l1[8:6]));
      preamble_part_p[0][1] <= times(freq_preamble_l1, 7'(preamble_l1[5:3]));
      preamble_part_p[0][0] <= times(freq_preamble_l1, 7'(preamble_l1[2:0]));
      output_pos_p <= grid_pos_l1 + timing_pos_l1;
      grid_pos_p <= grid_pos_l1;
      phi_p <= phi_l1;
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

  function automatic logic signed [FREQ_W+8:0] join_nibbles(part_t high, part_t low);
    return (FREQ_W + 9)'(high <<< 4) + (FREQ_W + 9)'(low);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_p) begin
      phase_l2 <= phase_p;
      step_high_l2 <= join_nibbles(step_part_p[2][1], step_part_p[2][0]);
      step_mid_l2 <= join_nibbles(step_part_p[1][1], step_part_p[1][0]);
      step_low_l2 <= join_nibbles(step_part_p[0][1], step_part_p[0][0]);
      preamble_high_l2 <= 26'(unsigned'(preamble_part_p[2][1]) << 6) + 26'(unsigned'(preamble_part_p[2][0]));
      preamble_mid_l2 <= (39'(unsigned'(preamble_part_p[1][1]) << 3) + 39'(unsigned'(preamble_part_p[1][0]))) << 6;
      preamble_low_l2 <= 39'(unsigned'(preamble_part_p[0][1]) << 3) + 39'(unsigned'(preamble_part_p[0][0]));
      output_pos_l2 <= output_pos_p;
      grid_high_l2 <= QUOT_W'(grid_pos_p >> 15);
      output_high_l2 <= QUOT_W'(output_pos_p >> 15);
      phi_l2 <= phi_p;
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
  // NCO step times phi in 1/768 sample, from phi bits 9:7, 6:5, 4:2 and 1:0
  logic signed [FREQ_W+3:0] grid_part_l4[4];

  function automatic logic signed [FREQ_W+3:0] step_times(logic [31:0] step, logic [2:0] factor);
    logic signed [FREQ_W+3:0] sum;
    sum = '0;
    for (int i = 0; i < 3; i++) if (factor[i]) sum = sum + ((FREQ_W + 4)'(signed'(step)) <<< i);
    return sum;
  endfunction

  function automatic logic [31:0] step_times_nibble(logic [31:0] step, logic [3:0] factor);
    logic [31:0] sum;
    sum = '0;
    for (int i = 0; i < 4; i++) if (factor[i]) sum = sum + (step << i);
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_l3) begin
      step_l4 <= step_l3;
      theta_base_l4 <= {phase_l3, 16'd0} - preamble_turn_l3;
      output_pos_l4 <= output_pos_l3;
      first_l4 <= SAMPLE_IDX_W'(grid_quot_l3 >> 19) - HISTORY;
      output_whole_l4 <= QUOT_W'(output_quot_l3 >> 19);
      grid_part_l4[3] <= step_times(step_l3, phi_l3[9:7]);
      grid_part_l4[2] <= step_times(step_l3, 3'(phi_l3[6:5]));
      grid_part_l4[1] <= step_times(step_l3, phi_l3[4:2]);
      grid_part_l4[0] <= step_times(step_l3, 3'(phi_l3[1:0]));
    end
  end

  // STAGE 5: FIRST SAMPLE PHASE PRODUCT, OUTPUT 0 BASE, GRID PHASE
  logic [31:0] step_l5;
  logic [31:0] theta_base_l5;
  logic [3:0][31:0] first_part_l5;  // step times each nibble of the first sample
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
      for (int k = 0; k < 4; k++) first_part_l5[k] <= step_times_nibble(step_l4, first_l4[4*k+:4]);
      first_l5 <= first_l4;
      output_whole_l5 <= SAMPLE_IDX_W'(output_whole_l4);
      output_frac_l5 <= MF_FRAC_W'(output_pos_l4 - output_base);
      grid_phase_l5 <= (((FREQ_W + GRID_W + 1)'(grid_part_l4[3]) <<< 7) +
          ((FREQ_W + GRID_W + 1)'(grid_part_l4[2]) <<< 5)) +
          (((FREQ_W + GRID_W + 1)'(grid_part_l4[1]) <<< 2) + (FREQ_W + GRID_W + 1)'(grid_part_l4[0]));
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
      theta_sum_l6 <= (theta_base_l5 + (first_part_l5[3] << 12)) + ((first_part_l5[2] << 8) +
          (first_part_l5[1] << 4) + first_part_l5[0]);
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
