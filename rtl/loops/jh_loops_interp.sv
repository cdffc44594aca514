// Fine interpolator, carrier NCO and rotator of one loop engine.
module jh_loops_interp
  import jh_pkg::*;
  import jh_loops_pkg::*;
(
    input logic clk,

    input logic              issue_valid,
    input logic [SLOT_W-1:0] issue_slot,
    input logic              load_valid,
    input logic [SLOT_W-1:0] load_slot,

    // each part of the engine reads the stages it works in
    // verilator lint_off UNUSEDSIGNAL
    input logic        [ENGINE_STAGES-1:0] valid_q,
    input engine_tag_t [ENGINE_STAGES-1:0] tag_q,
    // verilator lint_on UNUSEDSIGNAL
    input mf_cplx_t                        arrival,  // stage 1, zero for padding

    // the NCO and the interpolator read the upper bits of the phase and timing
    // verilator lint_off UNUSEDSIGNAL
    input logic        [             31:0] theta_s0,
    input logic signed [ENGINE_TAUS_W-1:0] tau_s0,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [  ENGINE_GM_W-1:0] gm_s1,
    input logic signed [     UF_EXP_W-1:0] gexp_s4,

    output engine_y_t sample,     // interpolated sample in stage 2, before its register
    output engine_y_t sample_s3,
    output engine_s_t norm_next,  // normalized sample in stage 6, before its register
    output engine_s_t norm_s6     // derotated sample scaled by the gain
);
  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int unsigned TAPS = 8;
  localparam int LINE = ENGINE_LINE;
  localparam int COEF_W = 13;
  localparam int COEF_FRAC = 12;
  localparam int COEF_PHASE_W = 8;
  localparam int unsigned COEF_STEP = COEF_W;
  localparam int COEF_WORD_W = 8 * COEF_W;
  localparam int SIN_INDEX_W = 9;  // quarter wave
  localparam int Y_W = ENGINE_Y_W;
  localparam int G_W = 18;  // gain times cos or sin, 14 fraction bits
  localparam int S_W = ENGINE_S_W;
  localparam logic signed [MF_W+COEF_W+3:0] ROUND_HALF = 1 << (COEF_FRAC - 1);
  localparam int TAU_FRAC = ENGINE_TAU_FRAC;
  localparam int GM_W = ENGINE_GM_W;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [12:0] trig_t;
  typedef mf_cplx_t [LINE-1:0] line_t;

  // DELAY LINES
  mf_cplx_t [SLOTS-1:0][LINE-1:0] line_q;

  // STAGE 0: DELAY LINE SNAPSHOT
  mf_cplx_t [LINE-1:0] line_s0;

  always_ff @(posedge clk) begin
    if (issue_valid) line_s0 <= line_q[issue_slot];
  end

  // STAGE 1: COEFFICIENTS, WINDOW, SINE AND COSINE
  logic [COEF_WORD_W-1:0] coef_word;
  logic [11:0] sin_mag;
  logic [11:0] cos_mag;
  logic [SIN_INDEX_W+1:0] nco_phase;
  logic [1:0] basepoint;

  assign nco_phase = theta_s0[31-:SIN_INDEX_W+2];
  assign basepoint = tau_s0[TAU_FRAC+1:TAU_FRAC];

  jh_loops_coef_table u_coef_table (
      .index(tau_s0[TAU_FRAC-1-:COEF_PHASE_W]),
      .value(coef_word)
  );

  jh_loops_sin_table u_sin_table (
      .index(nco_phase[SIN_INDEX_W] ? ~nco_phase[SIN_INDEX_W-1:0] : nco_phase[SIN_INDEX_W-1:0]),
      .value(sin_mag)
  );

  jh_loops_sin_table u_cos_table (
      .index(nco_phase[SIN_INDEX_W] ? nco_phase[SIN_INDEX_W-1:0] : ~nco_phase[SIN_INDEX_W-1:0]),
      .value(cos_mag)
  );

  coef_t [TAPS-1:0] coef_s1;
  mf_cplx_t [TAPS-1:0] window_s1;
  logic newest_s1;  // last tap takes the arriving sample
  logic signed [12:0] sin_s1;
  logic signed [12:0] cos_s1;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned m = 0; m < TAPS; m++) begin
        coef_s1[m] <= coef_t'(coef_word[COEF_STEP*m+:COEF_W]);
      end
      // tap m reads the sample 8 - basepoint - m back from the newest, basepoint -2 to 1
      for (int unsigned m = 0; m < TAPS; m++) begin
        unique case (basepoint)
          2'b10: window_s1[m] <= line_s0[9-m];
          2'b11: window_s1[m] <= line_s0[8-m];
          2'b00: window_s1[m] <= line_s0[7-m];
          2'b01: window_s1[m] <= (m == TAPS - 1) ? '0 : line_s0[6-m];
        endcase
      end
      newest_s1 <= basepoint == 2'b01;
      sin_s1 <= nco_phase[SIN_INDEX_W+1] ? -trig_t'({1'b0, sin_mag}) : trig_t'({1'b0, sin_mag});
      cos_s1 <= (nco_phase[SIN_INDEX_W+1] ^ nco_phase[SIN_INDEX_W]) ? -trig_t'({1'b0, cos_mag}) :
          trig_t'({1'b0, cos_mag});
    end
  end

  // STAGE 2: TAP PRODUCTS, GAIN TIMES PHASOR, DELAY LINE WRITE
  // Each tap product is kept as two partial products, the coefficient split as high x 2^7 + low
  // with the low part unsigned, and joined in the sum of stage 3.
  localparam int TAP_LOW_W = 7;
  localparam int TAP_HIGH_W = COEF_W - TAP_LOW_W;

  typedef logic signed [MF_W+TAP_HIGH_W-1:0] tap_high_t;
  typedef logic signed [MF_W+TAP_LOW_W:0] tap_low_t;

  tap_high_t [TAPS-1:0] tap_re_high_s2;
  tap_high_t [TAPS-1:0] tap_im_high_s2;
  tap_low_t [TAPS-1:0] tap_re_low_s2;
  tap_low_t [TAPS-1:0] tap_im_low_s2;
  logic signed [G_W-1:0] rot_re_s2;
  logic signed [G_W-1:0] rot_im_s2;
  mf_cplx_t [TAPS-1:0] window;
  logic signed [GM_W+13:0] gain_cos;
  logic signed [GM_W+13:0] gain_sin;

  always_comb begin
    window = window_s1;
    if (newest_s1) window[TAPS-1] = arrival;
    gain_cos = (GM_W + 14)'(signed'({1'b0, gm_s1})) * (GM_W + 14)'(cos_s1);
    gain_sin = (GM_W + 14)'(signed'({1'b0, gm_s1})) * (GM_W + 14)'(sin_s1);
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned m = 0; m < TAPS; m++) begin
        tap_re_high_s2[m] <= tap_high_t'(window[m].re) *
            tap_high_t'(signed'(coef_s1[m][COEF_W-1:TAP_LOW_W]));
        tap_im_high_s2[m] <= tap_high_t'(window[m].im) *
            tap_high_t'(signed'(coef_s1[m][COEF_W-1:TAP_LOW_W]));
        tap_re_low_s2[m] <= tap_low_t'(window[m].re) * tap_low_t'(signed'({1'b0, coef_s1[m][TAP_LOW_W-1:0]}));
        tap_im_low_s2[m] <= tap_low_t'(window[m].im) * tap_low_t'(signed'({1'b0, coef_s1[m][TAP_LOW_W-1:0]}));
      end
      rot_re_s2 <= G_W'(gain_cos >>> 12);
      rot_im_s2 <= G_W'(gain_sin >>> 12);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (load_valid && load_slot == SLOT_W'(s)) begin
        line_q[s] <= '0;
      end else if (valid_q[1] && tag_q[1].slot == SLOT_W'(s)) begin
        line_q[s] <= line_t'({line_q[s][LINE-2:0], arrival});
      end
    end
  end

  // STAGE 3: INTERPOLATED SAMPLE
  localparam int SUM_W = MF_W + COEF_W + 4;

  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  // Each derotation product reads its own copy of the sample and the gain phasor, which halves
  // the load on every bit.
  (* keep *) y_t y_rr_s3;
  (* keep *) y_t y_ri_s3;
  (* keep *) y_t y_ii_s3;
  (* keep *) y_t y_ir_s3;
  (* keep *) logic signed [G_W-1:0] rot_rr_s3;
  (* keep *) logic signed [G_W-1:0] rot_ir_s3;
  (* keep *) logic signed [G_W-1:0] rot_ii_s3;
  (* keep *) logic signed [G_W-1:0] rot_ri_s3;

  function automatic logic signed [SUM_W-1:0] tap_sum(tap_high_t [TAPS-1:0] high,
                                                      tap_low_t [TAPS-1:0] low);
    logic signed [SUM_W-1:0] high_sum;
    logic signed [SUM_W-1:0] low_sum;
    high_sum = ((SUM_W'(high[0]) + SUM_W'(high[1])) + (SUM_W'(high[2]) + SUM_W'(high[3]))) +
        ((SUM_W'(high[4]) + SUM_W'(high[5])) + (SUM_W'(high[6]) + SUM_W'(high[7])));
    low_sum = ((SUM_W'(low[0]) + SUM_W'(low[1])) + (SUM_W'(low[2]) + SUM_W'(low[3]))) +
        ((SUM_W'(low[4]) + SUM_W'(low[5])) + (SUM_W'(low[6]) + SUM_W'(low[7])));
    return (high_sum <<< TAP_LOW_W) + low_sum + ROUND_HALF;
  endfunction

  assign sum_re = tap_sum(tap_re_high_s2, tap_re_low_s2);
  assign sum_im = tap_sum(tap_im_high_s2, tap_im_low_s2);
  assign sample.re = y_t'(sum_re >>> COEF_FRAC);
  assign sample.im = y_t'(sum_im >>> COEF_FRAC);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      y_rr_s3   <= y_t'(sum_re >>> COEF_FRAC);
      y_ri_s3   <= y_t'(sum_re >>> COEF_FRAC);
      y_ii_s3   <= y_t'(sum_im >>> COEF_FRAC);
      y_ir_s3   <= y_t'(sum_im >>> COEF_FRAC);
      rot_rr_s3 <= rot_re_s2;
      rot_ir_s3 <= rot_re_s2;
      rot_ii_s3 <= rot_im_s2;
      rot_ri_s3 <= rot_im_s2;
    end
  end

  assign sample_s3.re = y_rr_s3;
  assign sample_s3.im = y_ii_s3;

  // STAGE 4: DEROTATION PARTIAL PRODUCTS
  // A phasor word r is split as high x 2^PART_LOW + low, with the low part unsigned.
  localparam int PART_LOW = 9;
  localparam int PART_W = Y_W + G_W - PART_LOW + 1;

  typedef logic signed [PART_W-1:0] part_t;

  function automatic part_t high_part(y_t value, logic signed [G_W-PART_LOW-1:0] high);
    return part_t'(value) * part_t'(high);
  endfunction

  function automatic part_t low_part(y_t value, logic [PART_LOW-1:0] low);
    return part_t'(value) * part_t'(signed'({1'b0, low}));
  endfunction

  part_t rr_high_s4;
  part_t rr_low_s4;
  part_t ii_high_s4;
  part_t ii_low_s4;
  part_t ir_high_s4;
  part_t ir_low_s4;
  part_t ri_high_s4;
  part_t ri_low_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      rr_high_s4 <= high_part(y_rr_s3, signed'(rot_rr_s3[G_W-1:PART_LOW]));
      rr_low_s4  <= low_part(y_rr_s3, rot_rr_s3[PART_LOW-1:0]);
      ii_high_s4 <= high_part(y_ii_s3, signed'(rot_ii_s3[G_W-1:PART_LOW]));
      ii_low_s4  <= low_part(y_ii_s3, rot_ii_s3[PART_LOW-1:0]);
      ir_high_s4 <= high_part(y_ir_s3, signed'(rot_ir_s3[G_W-1:PART_LOW]));
      ir_low_s4  <= low_part(y_ir_s3, rot_ir_s3[PART_LOW-1:0]);
      ri_high_s4 <= high_part(y_ri_s3, signed'(rot_ri_s3[G_W-1:PART_LOW]));
      ri_low_s4  <= low_part(y_ri_s3, rot_ri_s3[PART_LOW-1:0]);
    end
  end

  // STAGE 5: DEROTATED SAMPLE
  localparam int Z_W = Y_W + G_W + 1;

  logic signed [Z_W-1:0] z_re_s5;
  logic signed [Z_W-1:0] z_im_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      z_re_s5 <= ((Z_W'(rr_high_s4) + Z_W'(ii_high_s4)) <<< PART_LOW) +
          (Z_W'(rr_low_s4) + Z_W'(ii_low_s4));
      z_im_s5 <= ((Z_W'(ir_high_s4) - Z_W'(ri_high_s4)) <<< PART_LOW) +
          (Z_W'(ir_low_s4) - Z_W'(ri_low_s4));
    end
  end

  // STAGE 6: NORMALIZED SAMPLE
  logic signed [Z_W-1:0] z_re_shift;
  logic signed [Z_W-1:0] z_im_shift;
  logic signed [S_W-1:0] s_re_s6;
  logic signed [S_W-1:0] s_im_s6;

  function automatic logic signed [S_W-1:0] saturate_s(logic signed [Z_W-1:0] value);
    if (value > Z_W'((1 << (S_W - 1)) - 1)) return S_W'((1 << (S_W - 1)) - 1);
    if (value < -Z_W'(1 << (S_W - 1))) return -S_W'(1 << (S_W - 1));
    return S_W'(value);
  endfunction

  // 13 - exponent keeps three fraction bits, and exponents above 13 are taken as 13. The shift
  // is formed a stage early, one copy for each rail, because each bit drives a whole shifter.
  function automatic logic [4:0] norm_shift_of(logic signed [UF_EXP_W-1:0] exponent);
    return (exponent > 6'sd13) ? 5'd0 : 5'(unsigned'(6'sd13 - exponent));
  endfunction

  (* keep *) logic [4:0] norm_shift_re_s5;
  (* keep *) logic [4:0] norm_shift_im_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      norm_shift_re_s5 <= norm_shift_of(gexp_s4);
      norm_shift_im_s5 <= norm_shift_of(gexp_s4);
    end
  end

  assign z_re_shift = z_re_s5 >>> norm_shift_re_s5;
  assign z_im_shift = z_im_s5 >>> norm_shift_im_s5;

  assign norm_next.re = saturate_s(z_re_shift);
  assign norm_next.im = saturate_s(z_im_shift);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      s_re_s6 <= norm_next.re;
      s_im_s6 <= norm_next.im;
    end
  end

  assign norm_s6.re = s_re_s6;
  assign norm_s6.im = s_im_s6;

endmodule
