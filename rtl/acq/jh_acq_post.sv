// Acquisition estimates from the CORDIC angles and magnitude.
module jh_acq_post
  import jh_pkg::*;
#(
    parameter int MAG_W = 27
) (
    input logic clk,
    input logic rst_n,

    input logic                           in_valid,
    input logic        [       CTX_W-1:0] in_ctx,
    input logic signed [      CELL_W-1:0] in_cell,
    input logic        [SAMPLE_IDX_W-1:0] in_start,
    input logic signed [             5:0] in_shift,          // block shift of the sums
    input logic        [             5:0] in_energy_lead,
    input logic        [            15:0] in_energy_mant,    // 1.15
    input logic        [   ARRIVAL_W-1:0] in_guard_term,     // guard in 1/256 symbol
    input logic        [            15:0] in_slope_angle,
    input logic        [            15:0] in_timing_angle,
    input logic        [            15:0] in_rotated_angle,
    input logic        [       MAG_W-1:0] in_rotated_mag,

    input logic [GAIN_W-1:0] host_acq_gain_ref,

    output logic           acq_all_valid,
    output jh_acq_result_t acq_all_result
);

  localparam int STAGES = 13;
  localparam logic signed [15:0] STEP_LIMIT = 16'sd2048;  // half a cell, phase step per segment
  localparam logic [CELL_W-1:0] TIMING_ROW_LAST = 15;
  localparam int unsigned LAST_STAGE = STAGES;
  localparam logic [23:0] LOG2_Q8 = 24660;  // 320 log10(2) x 256
  localparam logic [31:0] WINDOW_FRACTION = 32'd15979173;  // window signal power over symbol power, Q.24
  localparam logic [31:0] NOISE_FLOOR = 32'd1024;  // 2^-14 in Q.24
  localparam int SEG_COMP_W = 17;
  localparam logic [DB_W-1:0] GAIN_CENTRE = DB_W'(GAIN_UNITY);
  localparam logic [7:0] RATIO_OFFSET = 8'(2 * 8 - 14);
  localparam logic [5:0] GAIN_EXP_TOP = 6'(8 + 8);
  localparam int AMP1_W = MAG_W + 16;
  localparam int AMP_FRAC = 28;  // fraction bits of the amplitude product
  localparam int AMP_FINE = 8;  // fraction bits kept for the gain, power and noise
  localparam logic [23:0] POWER_OFFSET = 24'((11 + AMP_FINE) * 24660);
  localparam logic [AMP1_W+23:0] AMP_ROUND = 1 << (AMP_FRAC - AMP_FINE - 1);
  localparam int unsigned FINE_BITS = AMP_W + AMP_FINE;
  localparam logic [4:0] FINE_TOP = 5'(AMP_W + AMP_FINE - 1);
  localparam logic [AMP_W+AMP_FINE-1:0] FINE_HALF = 1 << (AMP_FINE - 1);

  logic [STAGES:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[STAGES-1:1], in_valid};
  end

  // CARRIED FIELDS
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SAMPLE_IDX_W-1:0] start;
    logic signed [5:0] shift;
    logic [5:0] energy_lead;
    logic [15:0] energy_mant;
    logic [ARRIVAL_W-1:0] guard_term;
    logic [PHASE_W-1:0] phase;
    logic signed [FREQ_W-1:0] freq;
    logic signed [TAU_W-1:0] tau;
    logic signed [ARRIVAL_W-1:0] arrival;
    logic [AMP_W-1:0] amplitude;
    jh_ufloat_t gain;
    logic signed [DB_W-1:0] power;
  } carry_t;

  carry_t [STAGES:1] carry_q;
  carry_t [STAGES:2] carry_next;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      carry_q[1] <= '{
          ctx: in_ctx,
          start: in_start,
          shift: in_shift,
          energy_lead: in_energy_lead,
          energy_mant: in_energy_mant,
          guard_term: in_guard_term,
          default: '0
      };
    end
    for (int unsigned i = 2; i <= LAST_STAGE; i++) begin
      if (valid_q[i-1]) carry_q[i] <= carry_next[i];
    end
  end

  // STAGE 1: SLOPE AND PHASE IN PHASE UNITS
  logic signed [15:0] step_q1;  // residual phase step per segment
  logic signed [15:0] omega_q1;  // total phase step per symbol
  logic signed [CELL_W-1:0] cell_q1;
  logic [15:0] phase_a_q1;
  logic [11:0] tau_index_q1;  // carrier row and timing angle column
  logic [CELL_W-1:0] cell_abs;
  logic [3:0] timing_row;
  logic signed [15:0] timing_shifted;
  logic [7:0] timing_column;
  logic [MAG_W-1:0] mag_q1;
  logic signed [15:0] step_raw;
  logic signed [15:0] step;

  // The start-of-burst cell already places the carrier within half a cell, so the fine step
  // is held to that range. At low Es/N0 and large offsets the segment sums are too weak for
  // the step alone, and one wrong cell would put the segment loss table far off.
  assign step_raw = signed'(in_slope_angle - {in_cell[3:0], 12'd0});
  assign step = (step_raw > STEP_LIMIT) ? STEP_LIMIT : (step_raw < -STEP_LIMIT) ? -STEP_LIMIT : step_raw;

  // The carrier turns inside each segment sum and bends the timing curve, so the curve is
  // looked up in the row of the start-of-burst cell.
  always_comb begin
    cell_abs = unsigned'(in_cell[CELL_W-1] ? -in_cell : in_cell);
    timing_row = (cell_abs > TIMING_ROW_LAST) ? 4'd15 : cell_abs[3:0];
    timing_shifted = signed'(in_timing_angle) >>> 6;
    if (timing_shifted > 16'sd127) timing_column = 8'h7F;
    else if (timing_shifted < -16'sd128) timing_column = 8'h80;
    else timing_column = timing_shifted[7:0];
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      step_q1 <= step;
      omega_q1 <= (16'(in_cell) <<< 9) + (step >>> 3);
      cell_q1 <= in_cell;
      phase_a_q1 <= in_rotated_angle - unsigned'(16'(in_cell) * 16'sd1792);
      tau_index_q1 <= {timing_row, timing_column};
      mag_q1 <= in_rotated_mag;
    end
  end

  // STAGE 2: TABLES, FREQUENCY, SLOPE PHASE CORRECTION
  logic signed [TAU_W-1:0] tau;
  logic [TAU_W-1:0] tau_word;

  assign tau = signed'(tau_word);

  logic [SEG_COMP_W-1:0] seg_comp;
  logic [15:0] slope_comp;
  // the tables take the upper bits only
  // verilator lint_off UNUSEDSIGNAL
  logic [15:0] omega_abs;
  // verilator lint_on UNUSEDSIGNAL
  // the tables take the upper bits only
  // verilator lint_off UNUSEDSIGNAL
  logic [15:0] step_abs;
  // verilator lint_on UNUSEDSIGNAL

  assign omega_abs = unsigned'(omega_q1[15] ? -omega_q1 : omega_q1);
  assign step_abs  = unsigned'(step_q1[15] ? -step_q1 : step_q1);

  jh_acq_tau_table u_tau_table (
      .index(tau_index_q1),
      .value(tau_word)
  );

  jh_acq_segment_table u_segment_table (
      .index(omega_abs[13:3] | {11{|omega_abs[15:14]}}),
      .value(seg_comp)
  );

  jh_acq_slope_table u_slope_table (
      .index(step_abs[11:4] | {8{|step_abs[15:12]}}),
      .value(slope_comp)
  );

  logic signed [TAU_W-1:0] tau_q2;
  logic [SEG_COMP_W-1:0] seg_comp_q2;
  logic [15:0] slope_comp_q2;
  logic signed [FREQ_W-1:0] freq_q2;
  logic [15:0] phase_b_q2;
  logic signed [15:0] omega_q2;
  logic [MAG_W-1:0] mag_q2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      tau_q2 <= tau;
      seg_comp_q2 <= seg_comp;
      slope_comp_q2 <= slope_comp;
      freq_q2 <= (FREQ_W'(cell_q1) <<< 24) + (FREQ_W'(step_q1) <<< 12);
      phase_b_q2 <= phase_a_q1 - unsigned'(step_q1 <<< 2) + unsigned'(step_q1 >>> 4);
      omega_q2 <= omega_q1;
      mag_q2 <= mag_q1;
    end
  end

  // STAGE 3: SEGMENT LOSS, CENTRE PHASE PRODUCT, ARRIVAL
  logic [AMP1_W-1:0] amp1_q3;
  logic [31:0] comp_q3;
  logic [15:0] timing_comp;
  logic [7:0] tau_abs;

  assign tau_abs = 8'(unsigned'(tau_q2[TAU_W-1] ? -tau_q2 : tau_q2));

  jh_acq_timing_table u_timing_table (
      .index(tau_abs),
      .value(timing_comp)
  );

  logic signed [24:0] phase_shift_q3;
  logic [15:0] phase_b_q3;
  logic negative_q3;
  logic signed [FREQ_W-1:0] freq_q3;
  logic signed [TAU_W-1:0] tau_q3;
  logic signed [ARRIVAL_W-1:0] arrival_q3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      amp1_q3 <= AMP1_W'(mag_q2) * AMP1_W'(seg_comp_q2[15:0]);
      negative_q3 <= seg_comp_q2[16];
      comp_q3 <= slope_comp_q2 * timing_comp;
      phase_shift_q3 <= 25'(omega_q2) * 25'(tau_q2);
      phase_b_q3 <= phase_b_q2;
      freq_q3 <= freq_q2;
      tau_q3 <= tau_q2;
      arrival_q3 <= signed'((ARRIVAL_W'(carry_q[2].start) << 7) + unsigned'(ARRIVAL_W'(tau_q2)) - carry_q[2].guard_term);
    end
  end

  // STAGE 4: RESIDUAL SLOPE LOSS, PHASE
  logic [ AMP1_W+7:0] amp2_q4;
  logic [PHASE_W-1:0] phase_q4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      amp2_q4  <= (AMP1_W + 8)'(amp1_q3 >> 8) * (AMP1_W + 8)'(comp_q3 >> 14);
      phase_q4 <= phase_b_q3 + 16'(unsigned'(phase_shift_q3 >>> 8)) + {negative_q3, 15'd0};
    end
  end

  // STAGE 5: AMPLITUDE IN SELECT UNITS WITH FRACTION BITS
  localparam int FINE_W = AMP_W + AMP_FINE;
  logic [ FINE_W-1:0] amp_fine_q5;
  // fraction bits below the kept ones are rounded off
  // verilator lint_off UNUSEDSIGNAL
  logic [AMP1_W+23:0] amp_wide;
  // verilator lint_on UNUSEDSIGNAL

  assign amp_wide = (carry_q[4].shift < 0) ?
      ((AMP1_W + 24)'(amp2_q4) >> unsigned'(-carry_q[4].shift)) + AMP_ROUND :
      ((AMP1_W + 24)'(amp2_q4) << unsigned'(carry_q[4].shift)) + AMP_ROUND;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      if (|amp_wide[AMP1_W+23:FINE_W+AMP_FRAC-AMP_FINE]) amp_fine_q5 <= '1;
      else if (amp_wide[FINE_W+AMP_FRAC-AMP_FINE-1:AMP_FRAC] == '0)
        amp_fine_q5 <= FINE_W'(1 << AMP_FINE);
      else amp_fine_q5 <= amp_wide[FINE_W+AMP_FRAC-AMP_FINE-1:AMP_FRAC-AMP_FINE];
    end
  end

  // STAGE 6: AMPLITUDE LEADING ONE
  logic [4:0] amp_lead;
  // the table index takes 8 bits below the leading one
  // verilator lint_off UNUSEDSIGNAL
  logic [FINE_W-1:0] amp_aligned;
  // verilator lint_on UNUSEDSIGNAL
  logic [4:0] amp_lead_q6;
  logic [7:0] amp_index_q6;
  logic [AMP_W-1:0] amplitude_q6;
  logic [AMP_W:0] amp_round;

  always_comb begin
    amp_lead = '0;
    for (int unsigned b = 0; b < FINE_BITS; b++) begin
      if (amp_fine_q5[b]) amp_lead = 5'(b);
    end
    amp_aligned = amp_fine_q5 << (FINE_TOP - amp_lead);
    amp_round   = (AMP_W + 1)'((amp_fine_q5 + FINE_HALF) >> AMP_FINE);
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      amp_lead_q6  <= amp_lead;
      amp_index_q6 <= amp_aligned[FINE_W-2-:8];
      amplitude_q6 <= amp_round[AMP_W] ? '1 : amp_round[AMP_W-1:0];
    end
  end

  // STAGE 7: RECIPROCAL AND LOGARITHM
  logic [UF_MANT_W-1:0] recip;
  logic [14:0] log_fraction;

  jh_acq_recip_table u_recip_table (
      .index(amp_index_q6),
      .value(recip)
  );

  jh_acq_log_table u_log_table (
      .index(amp_index_q6),
      .value(log_fraction)
  );

  logic [UF_MANT_W-1:0] recip_q7;
  logic [4:0] amp_lead_q7;
  logic signed [23:0] power_q8_q7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      recip_q7 <= recip;
      amp_lead_q7 <= amp_lead_q6;
      power_q8_q7 <= signed'(24'(amp_lead_q6) * LOG2_Q8 + 24'(log_fraction) - POWER_OFFSET);
    end
  end

  // STAGE 8: RECIPROCAL SQUARED, POWER
  // 16 bits of the square are enough for the noise
  // verilator lint_off UNUSEDSIGNAL
  logic [2*UF_MANT_W-1:0] recip_sq_q8;
  // verilator lint_on UNUSEDSIGNAL
  logic [UF_MANT_W-1:0] recip_q8;
  logic [4:0] amp_lead_q8;
  logic signed [DB_W-1:0] power_q8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      recip_sq_q8 <= recip_q7 * recip_q7;
      recip_q8 <= recip_q7;
      amp_lead_q8 <= amp_lead_q7;
      power_q8 <= signed'(DB_W'(unsigned'((power_q8_q7 + 24'sd128) >>> 8)) - DB_W'(host_acq_gain_ref) + GAIN_CENTRE);
    end
  end

  // STAGE 9: ENERGY OVER AMPLITUDE SQUARED
  logic [31:0] ratio_q9;
  logic signed [7:0] ratio_shift_q9;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      ratio_q9 <= 32'(carry_q[8].energy_mant) * 32'(recip_sq_q8[2*UF_MANT_W-1-:16]);
      ratio_shift_q9 <= signed'(8'(carry_q[8].energy_lead) - 8'({amp_lead_q8, 1'b0}) + RATIO_OFFSET);
    end
  end

  // STAGE 10: FIXED POINT, Q.24
  logic [31:0] ratio_fixed_q10;
  logic [62:0] ratio_left;

  assign ratio_left = 63'(ratio_q9) << ratio_shift_q9[4:0];

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      if (ratio_shift_q9 < 0) begin
        ratio_fixed_q10 <= (ratio_shift_q9 < -8'sd31) ? '0 : ratio_q9 >> (-ratio_shift_q9);
      end else if (ratio_shift_q9 > 8'sd30 || |ratio_left[62:31]) begin
        ratio_fixed_q10 <= 32'h7FFF_FFFF;
      end else begin
        ratio_fixed_q10 <= ratio_left[31:0];
      end
    end
  end

  // STAGE 11: REMOVE SIGNAL SHARE
  logic [31:0] noise_fixed_q11;

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      noise_fixed_q11 <= (ratio_fixed_q10 > WINDOW_FRACTION + NOISE_FLOOR) ?
          ratio_fixed_q10 - WINDOW_FRACTION : NOISE_FLOOR;
    end
  end

  // STAGE 12: NOISE LEADING ONE
  logic [ 4:0] noise_lead;
  logic [ 4:0] noise_lead_q12;
  logic [31:0] noise_fixed_q12;

  always_comb begin
    noise_lead = '0;
    for (int unsigned b = 0; b < 31; b++) begin
      if (noise_fixed_q11[b]) noise_lead = 5'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      noise_lead_q12  <= noise_lead;
      noise_fixed_q12 <= noise_fixed_q11;
    end
  end

  // STAGE 13: RESULT
  // the mantissa takes 12 bits from the leading one
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] noise_aligned;
  // verilator lint_on UNUSEDSIGNAL
  assign noise_aligned = noise_fixed_q12 << (5'd30 - noise_lead_q12);

  // results joining the carried fields
  always_comb begin
    for (int unsigned i = 2; i <= LAST_STAGE; i++) carry_next[i] = carry_q[i-1];
    carry_next[4].freq = freq_q3;
    carry_next[4].tau = tau_q3;
    carry_next[4].arrival = arrival_q3;
    carry_next[5].phase = phase_q4;
    carry_next[7].amplitude = amplitude_q6;
    carry_next[9].gain = '{exponent: signed'(GAIN_EXP_TOP - 6'(amp_lead_q8)), mant: recip_q8};
    carry_next[9].power = power_q8;
  end

  always_ff @(posedge clk) begin
    if (valid_q[12]) begin
      acq_all_result.ctx <= carry_q[12].ctx;
      acq_all_result.start_index <= carry_q[12].start;
      acq_all_result.tau <= carry_q[12].tau;
      acq_all_result.phase <= carry_q[12].phase;
      acq_all_result.freq <= carry_q[12].freq;
      acq_all_result.amplitude <= carry_q[12].amplitude;
      acq_all_result.gain <= carry_q[12].gain;
      acq_all_result.noise <= '{
          exponent: signed'({1'b0, noise_lead_q12}) - 6'sd24,
          mant: noise_aligned[30-:UF_MANT_W]
      };
      acq_all_result.arrival <= carry_q[12].arrival;
      acq_all_result.power <= carry_q[12].power;
    end
  end

  assign acq_all_valid = valid_q[13];

endmodule
