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

  localparam int STAGES = 17;
  localparam logic signed [15:0] STEP_LIMIT = 16'sd2048;  // half a cell, phase step per segment
  localparam logic [CELL_W-1:0] TIMING_ROW_LAST = 15;
  localparam logic signed [CELL_W-1:0] NEAR_LIMIT = 5;
  localparam int unsigned LAST_STAGE = STAGES;
  localparam logic [23:0] LOG2_Q8 = 24660;  // 320 log10(2) x 256
  localparam logic [31:0] NOISE_FLOOR = 32'd1024;  // 2^-14 in Q.24
  localparam int SEG_COMP_W = 17;
  localparam logic [DB_W-1:0] GAIN_CENTRE = DB_W'(GAIN_UNITY);
  localparam logic [7:0] RATIO_OFFSET = 8'(2 * 8 - 14);
  localparam logic [5:0] GAIN_EXP_TOP = 6'(8 + 8);
  localparam int COMP_W = 34;  // slope, timing and segment compensation, UQ12.22
  localparam int COMP_KEPT_W = 20;  // UQ12.8 into the amplitude product
  localparam int MAG_LOW_W = 14;
  localparam int AMP2_W = MAG_W + COMP_KEPT_W;
  localparam int AMP_FRAC = 22;  // fraction bits of the amplitude product
  localparam int AMP_FINE = 8;  // fraction bits kept for the gain, power and noise
  localparam logic [23:0] POWER_OFFSET = 24'((11 + AMP_FINE) * 24660);
  localparam logic [AMP2_W+23:0] AMP_ROUND = 1 << (AMP_FRAC - AMP_FINE - 1);
  localparam int unsigned FINE_BITS = AMP_W + AMP_FINE;
  localparam logic [4:0] FINE_TOP = 5'(AMP_W + AMP_FINE - 1);
  localparam logic [AMP_W+AMP_FINE-1:0] FINE_HALF = 1 << (AMP_FINE - 1);
  localparam int BIAS_FREQ_W = 13;  // frequency bias in 2^22 per cycle per symbol
  localparam int BIAS_PHASE_W = 13;  // phase bias in 2^16 per turn
  localparam int BIAS_W = BIAS_FREQ_W + BIAS_PHASE_W;
  localparam int BIAS_FREQ_SHIFT = 9;  // to the result's 2^32 per cycle per sample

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
    logic [3:0] row;  // |cell|, clamped
    logic negative;  // cell below zero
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

  // STAGE 1: SLOPE AND PHASE IN PHASE UNITS
  // The sums arrive derotated by the hypothesis nearest the cell, h = -1 for cells up to -5
  // and +1 from 5, so the segment slope, the phase centre and the segment loss follow the
  // residual r = cell - 8 h. The frequency still counts from the whole cell.
  logic signed [15:0] step_q1;  // residual phase step per segment
  logic signed [15:0] omega_q1;  // residual phase step per symbol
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
  logic signed [CELL_W-1:0] residual;

  always_comb begin
    if (in_cell >= NEAR_LIMIT) residual = in_cell - CELL_W'(8);
    else if (in_cell <= -NEAR_LIMIT) residual = in_cell + CELL_W'(8);
    else residual = in_cell;
  end

  // The start-of-burst cell already places the carrier within half a cell, so the fine step
  // is held to that range. At low Es/N0 and large offsets the segment sums are too weak for
  // the step alone, and one wrong cell would put the segment loss table far off.
  assign step_raw = signed'(in_slope_angle - {residual[3:0], 12'd0});
  assign step = (step_raw > STEP_LIMIT) ? STEP_LIMIT : (step_raw < -STEP_LIMIT) ? -STEP_LIMIT : step_raw;

  // The carrier bends the timing curve and lowers the on-time gain, so both are looked up in
  // the row of the start-of-burst cell.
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
      carry_q[1] <= '{
          ctx: in_ctx,
          start: in_start,
          shift: in_shift,
          energy_lead: in_energy_lead,
          energy_mant: in_energy_mant,
          guard_term: in_guard_term,
          row: timing_row,
          negative: in_cell[CELL_W-1],
          default: '0
      };
      step_q1 <= step;
      omega_q1 <= (16'(residual) <<< 9) + (step >>> 3);
      cell_q1 <= in_cell;
      phase_a_q1 <= in_rotated_angle - unsigned'(16'(residual) * 16'sd1792);
      tau_index_q1 <= {timing_row, timing_column};
      mag_q1 <= in_rotated_mag;
    end
    for (int unsigned i = 2; i <= LAST_STAGE; i++) begin
      if (valid_q[i-1]) carry_q[i] <= carry_next[i];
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
  logic [MAG_W-1:0] mag_q2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      tau_q2 <= tau;
      seg_comp_q2 <= seg_comp;
      slope_comp_q2 <= slope_comp;
      freq_q2 <= (FREQ_W'(cell_q1) <<< 24) + (FREQ_W'(step_q1) <<< 12);
      phase_b_q2 <= phase_a_q1 - unsigned'(step_q1 <<< 2) + unsigned'(step_q1 >>> 4);
      mag_q2 <= mag_q1;
    end
  end

  // STAGE 3: TIMING LOSS, ESTIMATOR BIAS, ARRIVAL
  logic [15:0] timing_comp;
  logic [7:0] tau_abs;
  logic [7:0] tau_column;
  logic [BIAS_W-1:0] bias;

  assign tau_abs = 8'(unsigned'(tau_q2[TAU_W-1] ? -tau_q2 : tau_q2));
  assign tau_column = (tau_q2 > TAU_W'(127)) ? 8'h7F :
      (tau_q2 < -TAU_W'(128)) ? 8'h80 : tau_q2[7:0];

  jh_acq_timing_table u_timing_table (
      .index({carry_q[2].row, tau_abs}),
      .value(timing_comp)
  );

  // The offset pulse gives the segment slope and the phase carried back to symbol 0 an error
  // that follows the delay, up to several times the bound at Es/N0 10 dB near 10% offset. The
  // table holds the noiseless error of a positive cell, and a negative cell takes it negated.
  jh_acq_bias_table u_bias_table (
      .index({carry_q[2].row, tau_column}),
      .value(bias)
  );

  logic [15:0] timing_comp_q3;
  logic [15:0] slope_comp_q3;
  logic [SEG_COMP_W-1:0] seg_comp_q3;
  logic [MAG_W-1:0] mag_q3;
  logic [15:0] phase_b_q3;
  logic signed [FREQ_W-1:0] freq_q3;
  logic signed [TAU_W-1:0] tau_q3;
  logic signed [ARRIVAL_W-1:0] arrival_q3;
  logic [BIAS_W-1:0] bias_q3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      timing_comp_q3 <= timing_comp;
      bias_q3 <= bias;
      slope_comp_q3 <= slope_comp_q2;
      seg_comp_q3 <= seg_comp_q2;
      mag_q3 <= mag_q2;
      phase_b_q3 <= phase_b_q2;
      freq_q3 <= freq_q2;
      tau_q3 <= tau_q2;
      arrival_q3 <= signed'((ARRIVAL_W'(carry_q[2].start) << 7) + unsigned'(ARRIVAL_W'(tau_q2)) - carry_q[2].guard_term);
    end
  end

  // STAGE 4: SLOPE AND TIMING COMPENSATION, PHASE AND FREQUENCY LESS THE BIAS
  // The phase needs no timing term, because the pulse of an offset carrier through the matched
  // filter already carries the carrier phase of the symbol centre.
  logic [17:0] comp_q4;  // UQ4.14
  logic [15:0] seg_comp_q4;
  logic [MAG_W-1:0] mag_q4;
  logic [PHASE_W-1:0] phase_q4;
  logic signed [FREQ_W-1:0] freq_q4;
  logic signed [BIAS_FREQ_W:0] bias_freq;
  logic signed [BIAS_PHASE_W:0] bias_phase;

  always_comb begin
    bias_freq  = (BIAS_FREQ_W + 1)'(signed'(bias_q3[BIAS_FREQ_W-1:0]));
    bias_phase = (BIAS_PHASE_W + 1)'(signed'(bias_q3[BIAS_W-1:BIAS_FREQ_W]));
    if (carry_q[3].negative) begin
      bias_freq  = -bias_freq;
      bias_phase = -bias_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      comp_q4 <= 18'((32'(slope_comp_q3) * 32'(timing_comp_q3)) >> 14);
      seg_comp_q4 <= seg_comp_q3[15:0];
      mag_q4 <= mag_q3;
      phase_q4 <= phase_b_q3 + {seg_comp_q3[16], 15'd0} - unsigned'(PHASE_W'(bias_phase));
      freq_q4 <= freq_q3 - (FREQ_W'(bias_freq) <<< BIAS_FREQ_SHIFT);
    end
  end

  // STAGE 5: SEGMENT LOSS INTO THE COMPENSATION
  logic [COMP_KEPT_W-1:0] comp2_q5;
  logic [MAG_W-1:0] mag_q5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      comp2_q5 <= COMP_KEPT_W'((COMP_W'(comp_q4) * COMP_W'(seg_comp_q4)) >> (COMP_W - COMP_KEPT_W));
      mag_q5 <= mag_q4;
    end
  end

  // STAGES 6 AND 7: AMPLITUDE PRODUCT IN TWO HALVES
  localparam int LOW_PROD_W = MAG_LOW_W + COMP_KEPT_W;
  localparam int HIGH_PROD_W = MAG_W - MAG_LOW_W + COMP_KEPT_W;
  logic [LOW_PROD_W-1:0] amp_low_q6;
  logic [HIGH_PROD_W-1:0] amp_high_q6;
  logic [AMP2_W-1:0] amp2_q7;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      amp_low_q6  <= LOW_PROD_W'(mag_q5[MAG_LOW_W-1:0]) * LOW_PROD_W'(comp2_q5);
      amp_high_q6 <= HIGH_PROD_W'(mag_q5[MAG_W-1:MAG_LOW_W]) * HIGH_PROD_W'(comp2_q5);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      amp2_q7 <= (AMP2_W'(amp_high_q6) << MAG_LOW_W) + AMP2_W'(amp_low_q6);
    end
  end

  // STAGES 8 AND 9: AMPLITUDE IN SELECT UNITS WITH FRACTION BITS
  localparam int FINE_W = AMP_W + AMP_FINE;
  localparam int WIDE_W = AMP2_W + 24;
  logic [FINE_W-1:0] amp_fine_q9;
  logic [WIDE_W-1:0] amp_shifted_q8;
  // fraction bits below the kept ones are rounded off
  // verilator lint_off UNUSEDSIGNAL
  logic [WIDE_W-1:0] amp_wide;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      amp_shifted_q8 <= (carry_q[7].shift < 0) ?
          WIDE_W'(amp2_q7) >> unsigned'(-carry_q[7].shift) :
          WIDE_W'(amp2_q7) << unsigned'(carry_q[7].shift);
    end
  end

  assign amp_wide = amp_shifted_q8 + AMP_ROUND;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      if (|amp_wide[WIDE_W-1:FINE_W+AMP_FRAC-AMP_FINE]) amp_fine_q9 <= '1;
      else if (amp_wide[FINE_W+AMP_FRAC-AMP_FINE-1:AMP_FRAC] == '0)
        amp_fine_q9 <= FINE_W'(1 << AMP_FINE);
      else amp_fine_q9 <= amp_wide[FINE_W+AMP_FRAC-AMP_FINE-1:AMP_FRAC-AMP_FINE];
    end
  end

  // STAGE 10: AMPLITUDE LEADING ONE
  logic [4:0] amp_lead;
  // the table index takes 8 bits below the leading one
  // verilator lint_off UNUSEDSIGNAL
  logic [FINE_W-1:0] amp_aligned;
  // verilator lint_on UNUSEDSIGNAL
  logic [4:0] amp_lead_q10;
  logic [7:0] amp_index_q10;
  logic [AMP_W-1:0] amplitude_q10;
  logic [AMP_W:0] amp_round;

  always_comb begin
    amp_lead = '0;
    for (int unsigned b = 0; b < FINE_BITS; b++) begin
      if (amp_fine_q9[b]) amp_lead = 5'(b);
    end
    amp_aligned = amp_fine_q9 << (FINE_TOP - amp_lead);
    amp_round   = (AMP_W + 1)'((amp_fine_q9 + FINE_HALF) >> AMP_FINE);
  end

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      amp_lead_q10  <= amp_lead;
      amp_index_q10 <= amp_aligned[FINE_W-2-:8];
      amplitude_q10 <= amp_round[AMP_W] ? '1 : amp_round[AMP_W-1:0];
    end
  end

  // STAGE 11: RECIPROCAL AND LOGARITHM
  logic [UF_MANT_W-1:0] recip;
  logic [14:0] log_fraction;

  jh_acq_recip_table u_recip_table (
      .index(amp_index_q10),
      .value(recip)
  );

  jh_acq_log_table u_log_table (
      .index(amp_index_q10),
      .value(log_fraction)
  );

  logic [UF_MANT_W-1:0] recip_q11;
  logic [4:0] amp_lead_q11;
  logic signed [23:0] power_q8_q11;

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      recip_q11 <= recip;
      amp_lead_q11 <= amp_lead_q10;
      power_q8_q11 <= signed'(24'(amp_lead_q10) * LOG2_Q8 + 24'(log_fraction) - POWER_OFFSET);
    end
  end

  // STAGE 12: RECIPROCAL SQUARED, POWER
  // 16 bits of the square are enough for the noise
  // verilator lint_off UNUSEDSIGNAL
  logic [2*UF_MANT_W-1:0] recip_sq_q12;
  // verilator lint_on UNUSEDSIGNAL
  logic [UF_MANT_W-1:0] recip_q12;
  logic [4:0] amp_lead_q12;
  logic signed [DB_W-1:0] power_q12;

  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      recip_sq_q12 <= recip_q11 * recip_q11;
      recip_q12 <= recip_q11;
      amp_lead_q12 <= amp_lead_q11;
      power_q12 <= signed'(DB_W'(unsigned'((power_q8_q11 + 24'sd128) >>> 8)) - DB_W'(host_acq_gain_ref) + GAIN_CENTRE);
    end
  end

  // STAGE 13: ENERGY OVER AMPLITUDE SQUARED
  logic [31:0] ratio_q13;
  logic signed [7:0] ratio_shift_q13;

  always_ff @(posedge clk) begin
    if (valid_q[12]) begin
      ratio_q13 <= 32'(carry_q[12].energy_mant) * 32'(recip_sq_q12[2*UF_MANT_W-1-:16]);
      ratio_shift_q13 <= signed'(8'(carry_q[12].energy_lead) - 8'({amp_lead_q12, 1'b0}) + RATIO_OFFSET);
    end
  end

  // STAGE 14: FIXED POINT, Q.24
  logic [31:0] ratio_fixed_q14;
  logic [62:0] ratio_left;

  assign ratio_left = 63'(ratio_q13) << ratio_shift_q13[4:0];

  always_ff @(posedge clk) begin
    if (valid_q[13]) begin
      if (ratio_shift_q13 < 0) begin
        ratio_fixed_q14 <= (ratio_shift_q13 < -8'sd31) ? '0 : ratio_q13 >> (-ratio_shift_q13);
      end else if (ratio_shift_q13 > 8'sd30 || |ratio_left[62:31]) begin
        ratio_fixed_q14 <= 32'h7FFF_FFFF;
      end else begin
        ratio_fixed_q14 <= ratio_left[31:0];
      end
    end
  end

  // STAGE 15: REMOVE SIGNAL SHARE
  // The window's signal power over the symbol power falls with the carrier offset, as the
  // matched filter at the planned carrier passes less of the pulse.
  logic [24:0] share;

  jh_acq_share_table u_share_table (
      .index(carry_q[14].row),
      .value(share)
  );

  logic [31:0] noise_fixed_q15;

  always_ff @(posedge clk) begin
    if (valid_q[14]) begin
      noise_fixed_q15 <= (ratio_fixed_q14 > 32'(share) + NOISE_FLOOR) ?
          ratio_fixed_q14 - 32'(share) : NOISE_FLOOR;
    end
  end

  // STAGE 16: NOISE LEADING ONE
  logic [ 4:0] noise_lead;
  logic [ 4:0] noise_lead_q16;
  logic [31:0] noise_fixed_q16;

  always_comb begin
    noise_lead = '0;
    for (int unsigned b = 0; b < 31; b++) begin
      if (noise_fixed_q15[b]) noise_lead = 5'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[15]) begin
      noise_lead_q16  <= noise_lead;
      noise_fixed_q16 <= noise_fixed_q15;
    end
  end

  // STAGE 17: RESULT
  // the mantissa takes 12 bits from the leading one
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] noise_aligned;
  // verilator lint_on UNUSEDSIGNAL
  assign noise_aligned = noise_fixed_q16 << (5'd30 - noise_lead_q16);

  // results joining the carried fields
  always_comb begin
    for (int unsigned i = 2; i <= LAST_STAGE; i++) carry_next[i] = carry_q[i-1];
    carry_next[5].freq = freq_q4;
    carry_next[4].tau = tau_q3;
    carry_next[4].arrival = arrival_q3;
    carry_next[5].phase = phase_q4;
    carry_next[11].amplitude = amplitude_q10;
    carry_next[13].gain = '{exponent: signed'(GAIN_EXP_TOP - 6'(amp_lead_q12)), mant: recip_q12};
    carry_next[13].power = power_q12;
  end

  always_ff @(posedge clk) begin
    if (valid_q[16]) begin
      acq_all_result.ctx <= carry_q[16].ctx;
      acq_all_result.start_index <= carry_q[16].start;
      acq_all_result.tau <= carry_q[16].tau;
      acq_all_result.phase <= carry_q[16].phase;
      acq_all_result.freq <= carry_q[16].freq;
      acq_all_result.amplitude <= carry_q[16].amplitude;
      acq_all_result.gain <= carry_q[16].gain;
      acq_all_result.noise <= '{
          exponent: signed'({1'b0, noise_lead_q16}) - 6'sd24,
          mant: noise_aligned[30-:UF_MANT_W]
      };
      acq_all_result.arrival <= carry_q[16].arrival;
      acq_all_result.power <= carry_q[16].power;
    end
  end

  assign acq_all_valid = valid_q[17];

endmodule
