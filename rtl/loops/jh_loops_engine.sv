// One loop engine: fine interpolator, carrier NCO, digital gain and the three loops of eight contexts.
module jh_loops_engine
  import jh_pkg::*;
  import jh_loops_pkg::*;
#(
    parameter logic [PIPE_W-1:0] PIPE = '0
) (
    input logic clk,
    input logic rst_n,

    input logic           acq_loops_valid,  // result for a context of this pipe
    // the engine takes the context number, frequency and gain of a result
    // verilator lint_off UNUSEDSIGNAL
    input jh_acq_result_t acq_loops_result,
    // verilator lint_on UNUSEDSIGNAL

    input logic       [SLOTS_PER_PIPE-1:0] mf_engine_ready,
    input logic                            mf_engine_valid,
    // only the data and last flag of a sample are used
    // verilator lint_off UNUSEDSIGNAL
    input mf_sample_t                      mf_engine_sample,
    // verilator lint_on UNUSEDSIGNAL

    output logic              engine_mf_pop_valid,
    output logic [SLOT_W-1:0] engine_mf_pop_slot,

    input logic                  plan_loops_arm_valid,   // arm for a context of this pipe
    input logic     [SLOT_W-1:0] plan_loops_arm_slot,
    input logic     [ LEN_W-1:0] plan_loops_arm_length,
    input jh_rate_e              plan_loops_arm_rate,

    input logic              plan_loops_release_valid,
    input logic [SLOT_W-1:0] plan_loops_release_slot,

    input jh_cfg_loops_t host_loops_cfg,

    output logic         loops_demap_valid,
    output jh_symbol_t   loops_demap_symbol,
    output logic         loops_report_valid,
    output jh_loop_end_t loops_report_end
);
  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int COUNT_W = LEN_W + 1;
  localparam int unsigned TAPS = 8;
  localparam int LINE = 10;  // stored samples before the newest
  localparam int COEF_W = 13;
  localparam int COEF_FRAC = 12;
  localparam int COEF_PHASE_W = 8;
  localparam int unsigned COEF_STEP = COEF_W;
  localparam int COEF_WORD_W = 8 * COEF_W;
  localparam int SIN_INDEX_W = 9;  // quarter wave
  localparam int Y_W = 19;  // interpolator output, two fraction bits
  localparam int G_W = 18;  // gain times cos or sin, 14 fraction bits
  localparam int S_W = 18;  // normalized sample, three fraction bits
  localparam logic signed [MF_W+COEF_W+3:0] ROUND_HALF = 1 << (COEF_FRAC - 1);
  localparam int TAU_FRAC = 24;  // eight bits below the interpolator phase keep the shifted loop terms unbiased
  localparam int TAUS_W = 28;  // timing state in samples
  localparam int GM_W = 16;  // gain mantissa, 14 fraction bits
  localparam int EN_W = 24;
  localparam int ERR_W = 18;
  localparam logic signed [ERR_W-1:0] AMP_TARGET = 5793;  // SYM_ONE sqrt(2) with three fraction bits
  localparam logic [COUNT_W-1:0] FIRST_DATA = 13;  // sample number of the first data symbol
  localparam logic [COUNT_W-1:0] PREAMBLE_SAMPLES = COUNT_W'(2 * PREAMBLE_LEN - 12);
  localparam logic signed [TAUS_W-1:0] TAU_MAX = TAUS_W'((2 << TAU_FRAC) - 1);
  localparam logic signed [TAUS_W-1:0] TAU_MIN = -TAUS_W'(2 << TAU_FRAC);
  localparam logic [GM_W-1:0] GM_MIN = GM_W'(1 << 13);

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [TAUS_W-1:0] tau_t;
  typedef logic signed [TAUS_W+1:0] terr_t;
  typedef logic signed [UF_EXP_W-1:0] gexp_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [12:0] trig_t;
  typedef mf_cplx_t [LINE-1:0] line_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [COUNT_W-1:0] index;
    logic strobe;  // on-time sample
    logic update;  // loops run on this symbol
    logic first;
    logic last;
    logic pad;  // zero symbol after the feed has ended
    logic [1:0] stage;
    logic quad_close;  // first symbol after stage 0
  } tag_t;

  // CONTEXT STATE
  logic [SLOTS-1:0][31:0] theta_q;
  logic [SLOTS-1:0][31:0] freq_q;
  tau_t [SLOTS-1:0] tau_q;
  tau_t [SLOTS-1:0] drift_q;
  logic [SLOTS-1:0][GM_W-1:0] gm_q;
  gexp_t [SLOTS-1:0] gexp_q;
  err_t [SLOTS-1:0] eprev_q;
  terr_t [SLOTS-1:0] terr_q;  // Gardner error of the previous symbol
  mf_cplx_t [SLOTS-1:0][LINE-1:0] line_q;
  logic [SLOTS-1:0][2*Y_W-1:0] yprev_q;
  logic [SLOTS-1:0][2*Y_W-1:0] ymid_q;
  logic [SLOTS-1:0][LEN_W-1:0] length_q;
  logic [SLOTS-1:0][RATE_W-1:0] rate_q;

  // SCHEDULER
  logic issue_valid;
  logic issue_pad;
  logic [COUNT_W-1:0] pop_index;
  logic pop_last;
  logic [SLOT_W-1:0] load_slot;
  logic feed_end_valid;
  logic [11:0] valid_q;
  tag_t [11:0] tag_q;

  assign load_slot = acq_loops_result.ctx[SLOT_W-1:0];

  jh_loops_sched #(
      .COUNT_W(COUNT_W)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(acq_loops_valid),
      .load_slot(load_slot),
      .load_total({length_q[load_slot], 1'b0} - PREAMBLE_SAMPLES),
      .stop_valid(plan_loops_release_valid),
      .stop_slot(plan_loops_release_slot),
      .feed_end_valid(feed_end_valid),
      .feed_end_slot(tag_q[1].slot),
      .mf_engine_ready(mf_engine_ready),
      .engine_mf_pop_valid(engine_mf_pop_valid),
      .engine_mf_pop_slot(engine_mf_pop_slot),
      .issue_valid(issue_valid),
      .issue_pad(issue_pad),
      .pop_index(pop_index),
      .pop_last(pop_last)
  );

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[10:0], issue_valid};
  end

  assign feed_end_valid = valid_q[1] && !tag_q[1].pad && mf_engine_sample.last;

  tag_t tag_in;
  mf_cplx_t arrival;  // sample of the issue, zero for padding

  assign arrival = tag_q[1].pad ? '0 : mf_engine_sample.data;

  logic [COUNT_W-1:0] symbol_index;

  assign symbol_index = (pop_index - FIRST_DATA) >> 1;

  always_comb begin
    tag_in.slot   = engine_mf_pop_slot;
    tag_in.index  = pop_index;
    tag_in.strobe = pop_index[0];
    tag_in.update = pop_index[0] && pop_index >= FIRST_DATA;
    tag_in.first  = pop_index == FIRST_DATA;
    tag_in.last   = pop_last;
    tag_in.pad    = issue_pad;
    if (symbol_index < COUNT_W'(host_loops_cfg.stage_symbols[0])) tag_in.stage = 2'd0;
    else if (symbol_index < COUNT_W'(host_loops_cfg.stage_symbols[1])) tag_in.stage = 2'd1;
    else tag_in.stage = 2'd2;
    tag_in.quad_close = symbol_index == COUNT_W'(host_loops_cfg.stage_symbols[0]);
  end

  always_ff @(posedge clk) begin
    if (issue_valid) tag_q[0] <= tag_in;
    for (int unsigned i = 1; i < 12; i++) begin
      if (valid_q[i-1]) tag_q[i] <= tag_q[i-1];
    end
  end

  // STAGE 0: STATE SNAPSHOT
  logic [31:0] theta_s0;
  logic [31:0] freq_s0;
  logic signed [TAUS_W-1:0] tau_s0;
  logic signed [TAUS_W-1:0] drift_s0;
  logic [GM_W-1:0] gm_s0;
  logic signed [UF_EXP_W-1:0] gexp_s0;
  logic signed [ERR_W-1:0] eprev_s0;
  mf_cplx_t [LINE-1:0] line_s0;
  logic [2*Y_W-1:0] yprev_s0;
  logic [2*Y_W-1:0] ymid_s0;

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      theta_s0 <= theta_q[engine_mf_pop_slot];
      freq_s0 <= freq_q[engine_mf_pop_slot];
      tau_s0 <= tau_q[engine_mf_pop_slot];
      drift_s0 <= drift_q[engine_mf_pop_slot];
      gm_s0 <= gm_q[engine_mf_pop_slot];
      gexp_s0 <= gexp_q[engine_mf_pop_slot];
      eprev_s0 <= eprev_q[engine_mf_pop_slot];
      line_s0 <= line_q[engine_mf_pop_slot];
      yprev_s0 <= yprev_q[engine_mf_pop_slot];
      ymid_s0 <= ymid_q[engine_mf_pop_slot];
    end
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
      .index(nco_phase[SIN_INDEX_W] ? ~nco_phase[SIN_INDEX_W-1:0] :
             nco_phase[SIN_INDEX_W-1:0]),
      .value(sin_mag)
  );

  jh_loops_sin_table u_cos_table (
      .index(nco_phase[SIN_INDEX_W] ? nco_phase[SIN_INDEX_W-1:0] :
             ~nco_phase[SIN_INDEX_W-1:0]),
      .value(cos_mag)
  );

  coef_t [TAPS-1:0] coef_s1;
  mf_cplx_t [TAPS-1:0] window_s1;
  logic newest_s1;  // last tap takes the arriving sample
  logic signed [12:0] sin_s1;
  logic signed [12:0] cos_s1;
  logic [GM_W+1:0] gm2_s1;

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
      gm2_s1 <= (GM_W + 2)'((2 * GM_W)'(gm_s0) * (2 * GM_W)'(gm_s0) >> 14);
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

  logic [GM_W-1:0] gm_s1;

  always_ff @(posedge clk) begin
    if (valid_q[0]) gm_s1 <= gm_s0;
  end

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

  // snapshot fields needed after stage 0
  logic [31:0] theta_d[10:1];
  logic [31:0] freq_d[10:1];
  logic signed [TAUS_W-1:0] tau_d[10:1];
  logic signed [TAUS_W-1:0] drift_d[10:1];
  logic [GM_W-1:0] gm_d[10:1];
  logic signed [UF_EXP_W-1:0] gexp_d[10:1];
  logic signed [ERR_W-1:0] eprev_d[10:1];
  logic [GM_W+1:0] gm2_d[10:2];
  logic [2*Y_W-1:0] ymid_d[6:1];

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      theta_d[1] <= theta_s0;
      freq_d[1] <= freq_s0;
      tau_d[1] <= tau_s0;
      drift_d[1] <= drift_s0;
      gm_d[1] <= gm_s0;
      gexp_d[1] <= gexp_s0;
      eprev_d[1] <= eprev_s0;
      ymid_d[1] <= ymid_s0;
    end
    if (valid_q[1]) gm2_d[2] <= gm2_s1;
    for (int unsigned i = 2; i <= 10; i++) begin
      if (valid_q[i-1]) begin
        theta_d[i] <= theta_d[i-1];
        freq_d[i] <= freq_d[i-1];
        tau_d[i] <= tau_d[i-1];
        drift_d[i] <= drift_d[i-1];
        gm_d[i] <= gm_d[i-1];
        gexp_d[i] <= gexp_d[i-1];
        eprev_d[i] <= eprev_d[i-1];
      end
    end
    for (int unsigned i = 3; i <= 10; i++) begin
      if (valid_q[i-1]) gm2_d[i] <= gm2_d[i-1];
    end
    for (int unsigned i = 2; i <= 6; i++) begin
      if (valid_q[i-1]) ymid_d[i] <= ymid_d[i-1];
    end
  end

  logic [2*Y_W-1:0] yprev_d[3:1];

  always_ff @(posedge clk) begin
    if (valid_q[0]) yprev_d[1] <= yprev_s0;
    if (valid_q[1]) yprev_d[2] <= yprev_d[1];
    if (valid_q[2]) yprev_d[3] <= yprev_d[2];
  end

  // STAGE 4: DEROTATION PARTIAL PRODUCTS, GARDNER DIFFERENCE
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
  logic signed [Y_W:0] diff_re_s4;
  logic signed [Y_W:0] diff_im_s4;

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
      diff_re_s4 <= (Y_W + 1)'(y_t'(yprev_d[3][Y_W-1:0])) - (Y_W + 1)'(y_rr_s3);
      diff_im_s4 <= (Y_W + 1)'(y_t'(yprev_d[3][2*Y_W-1:Y_W])) - (Y_W + 1)'(y_ii_s3);
    end
  end

  // STAGE 5: DEROTATED SAMPLE, GARDNER PARTIAL PRODUCTS
  localparam int Z_W = Y_W + G_W + 1;
  localparam int MID_LOW = 9;
  localparam int GARD_PART_W = 2 * Y_W - MID_LOW + 2;

  typedef logic signed [GARD_PART_W-1:0] gard_part_t;

  logic signed [Z_W-1:0] z_re_s5;
  logic signed [Z_W-1:0] z_im_s5;
  gard_part_t gard_re_high_s5;
  gard_part_t gard_re_low_s5;
  gard_part_t gard_im_high_s5;
  gard_part_t gard_im_low_s5;
  y_t mid_re;
  y_t mid_im;

  assign mid_re = y_t'(ymid_d[4][Y_W-1:0]);
  assign mid_im = y_t'(ymid_d[4][2*Y_W-1:Y_W]);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      z_re_s5 <= ((Z_W'(rr_high_s4) + Z_W'(ii_high_s4)) <<< PART_LOW) +
          (Z_W'(rr_low_s4) + Z_W'(ii_low_s4));
      z_im_s5 <= ((Z_W'(ir_high_s4) - Z_W'(ri_high_s4)) <<< PART_LOW) +
          (Z_W'(ir_low_s4) - Z_W'(ri_low_s4));
      gard_re_high_s5 <= gard_part_t'(diff_re_s4) * gard_part_t'(signed'(mid_re[Y_W-1:MID_LOW]));
      gard_re_low_s5 <= gard_part_t'(diff_re_s4) * gard_part_t'(signed'({1'b0, mid_re[MID_LOW-1:0]}));
      gard_im_high_s5 <= gard_part_t'(diff_im_s4) * gard_part_t'(signed'(mid_im[Y_W-1:MID_LOW]));
      gard_im_low_s5 <= gard_part_t'(diff_im_s4) * gard_part_t'(signed'({1'b0, mid_im[MID_LOW-1:0]}));
    end
  end

  // STAGE 6: NORMALIZED SAMPLE, GARDNER SUM
  logic signed [Z_W-1:0] z_re_shift;
  logic signed [Z_W-1:0] z_im_shift;
  logic signed [S_W-1:0] s_re_s6;
  logic signed [S_W-1:0] s_im_s6;
  logic signed [2*Y_W+2:0] gard_sum_s6;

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
      norm_shift_re_s5 <= norm_shift_of(gexp_d[4]);
      norm_shift_im_s5 <= norm_shift_of(gexp_d[4]);
    end
  end

  assign z_re_shift = z_re_s5 >>> norm_shift_re_s5;
  assign z_im_shift = z_im_s5 >>> norm_shift_im_s5;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      s_re_s6 <= saturate_s(z_re_shift);
      s_im_s6 <= saturate_s(z_im_shift);
      gard_sum_s6 <= (((2 * Y_W + 3)'(gard_re_high_s5) + (2 * Y_W + 3)'(gard_im_high_s5)) <<< MID_LOW) +
          ((2 * Y_W + 3)'(gard_re_low_s5) + (2 * Y_W + 3)'(gard_im_low_s5));
    end
  end

  // STAGE 7: SYMBOL, DETECTORS, GARDNER NORMALIZATION
  logic signed [S_W:0] costas;
  logic [S_W:0] amp_sum;
  logic signed [6:0] gard_shift;
  logic signed [EN_W-1:0] gard_norm;
  logic signed [SYM_W-1:0] sym_re;
  logic signed [SYM_W-1:0] sym_im;

  function automatic logic signed [SYM_W-1:0] round_symbol(logic signed [S_W-1:0] value);
    logic signed [S_W-3:0] rounded;
    rounded = (S_W - 2)'(((S_W + 1)'(value) + (S_W + 1)'(4)) >>> 3);
    if (rounded > (S_W - 2)'((1 << (SYM_W - 1)) - 1)) return SYM_W'((1 << (SYM_W - 1)) - 1);
    if (rounded < -(S_W - 2)'((1 << (SYM_W - 1)) - 1)) return -SYM_W'((1 << (SYM_W - 1)) - 1);
    return SYM_W'(rounded);
  endfunction

  function automatic logic signed [EN_W-1:0] shift_saturate(logic signed [2*Y_W+2:0] value,
                                                            logic right, logic [6:0] right_amount,
                                                            logic [6:0] left_amount);
    logic signed [2*Y_W+2+40:0] wide;
    if (right) wide = (2 * Y_W + 43)'(value) >>> right_amount;
    else wide = (2 * Y_W + 43)'(value) <<< left_amount;
    if (wide > (2 * Y_W + 43)'((1 << (EN_W - 1)) - 1)) return EN_W'((1 << (EN_W - 1)) - 1);
    if (wide < -(2 * Y_W + 43)'((1 << (EN_W - 1)) - 1)) return -EN_W'((1 << (EN_W - 1)) - 1);
    return EN_W'(wide);
  endfunction

  assign costas = (s_re_s6[S_W-1] ? -(S_W + 1)'(s_im_s6) : (S_W + 1)'(s_im_s6)) -
      (s_im_s6[S_W-1] ? -(S_W + 1)'(s_re_s6) : (S_W + 1)'(s_re_s6));
  assign amp_sum = (S_W + 1)'(unsigned'(s_re_s6[S_W-1] ? -s_re_s6 : s_re_s6)) +
      (S_W + 1)'(unsigned'(s_im_s6[S_W-1] ? -s_im_s6 : s_im_s6));
  // The Gardner shift, 2 exponent - 4, is split into its direction and a magnitude for each
  // shifter a stage early, for the same reason as the normalization shift.
  logic gard_right_s6;
  (* keep *) logic [6:0] gard_right_shift_s6;
  (* keep *) logic [6:0] gard_left_shift_s6;

  assign gard_shift = 7'(gexp_d[5]) * 7'sd2 - 7'sd4;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      gard_right_s6 <= gard_shift < 0;
      gard_right_shift_s6 <= unsigned'(-gard_shift);
      gard_left_shift_s6 <= unsigned'(gard_shift);
    end
  end

  assign gard_norm = shift_saturate(gard_sum_s6, gard_right_s6, gard_right_shift_s6, gard_left_shift_s6);
  assign sym_re = round_symbol(s_re_s6);
  assign sym_im = round_symbol(s_im_s6);

  logic signed [ERR_W-1:0] costas_s7;
  logic signed [ERR_W-1:0] amp_err_s7;
  logic signed [ EN_W-1:0] gard_s7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      // error in phase units is about twice the detector output at this scale
      costas_s7 <= (costas > (S_W + 1)'(16383)) ? ERR_W'(32767) :
          (costas < -(S_W + 1)'(16383)) ? -ERR_W'(32767) : ERR_W'(costas <<< 1);
      amp_err_s7 <= AMP_TARGET - err_t'(signed'({1'b0, amp_sum}));
      gard_s7 <= gard_norm;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loops_demap_valid <= 1'b0;
    end else begin
      loops_demap_valid <= valid_q[6] && tag_q[6].update;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6] && tag_q[6].update) begin
      loops_demap_symbol.ctx   <= {PIPE, tag_q[6].slot};
      loops_demap_symbol.first <= tag_q[6].first;
      loops_demap_symbol.last  <= tag_q[6].last;
      if (tag_q[6].pad) begin
        loops_demap_symbol.data <= '0;
      end else begin
        loops_demap_symbol.data.re <= sym_re;
        loops_demap_symbol.data.im <= sym_im;
      end
    end
  end

  // STAGE 8: LOOP TERMS
  function automatic logic [4:0] stage_shift(logic [2:0][4:0] shifts, logic [1:0] stage);
    case (stage)
      2'd0: return shifts[0];
      2'd1: return shifts[1];
      default: return shifts[2];
    endcase
  endfunction

  logic [4:0] carrier_kp;
  logic [4:0] carrier_ki;
  logic quad_on;
  logic quad_close;
  err_t quad_error;

  assign carrier_kp = stage_shift(host_loops_cfg.carrier_kp_shift, tag_q[7].stage);
  assign carrier_ki = stage_shift(host_loops_cfg.carrier_ki_shift, tag_q[7].stage);
  assign quad_on = host_loops_cfg.quad_enable && tag_q[7].stage == 2'd0;
  assign quad_close = host_loops_cfg.quad_enable && tag_q[7].quad_close;

  // The quadricorrelator terms telescope, so when stage 0 ends the integrator would keep the
  // gain times the last Costas output alone, one symbol's noise. The first symbol after stage 0
  // takes that residue back out.
  always_comb begin
    if (quad_on) quad_error = err_t'(costas_s7 - eprev_d[7]);
    else if (quad_close) quad_error = -eprev_d[7];
    else quad_error = '0;
  end

  logic signed [31:0] prop_s8;
  logic signed [31:0] integ_s8;
  logic signed [31:0] quad_s8;
  logic signed [GM_W+1:0] gain_step_s8;
  localparam int GAIN_PART = 5;  // gain squared taken five bits at a time
  localparam int GAIN_PARTS = 4;
  logic signed [EN_W+GAIN_PART:0] gard_part_s8[GAIN_PARTS];  // Gardner error times gain squared, by part
  logic [GAIN_PARTS*GAIN_PART-1:0] gain_square;

  assign gain_square = (GAIN_PARTS * GAIN_PART)'(gm2_d[7]);
  logic signed [ERR_W-1:0] costas_s8;
  terr_t terr_prop_s8;
  terr_t terr_integ_s8;

  // Timing terms round to nearest. A truncated integral term leaves a bias of half a step per
  // symbol in the drift, which the loop cancels with a standing timing offset of several
  // thousandths of a symbol. The stored error, the shifts and their rounding constants are
  // fetched a stage early to keep the add and shift alone in stage 8.
  localparam int ROUND_W = TAUS_W + 8;
  typedef logic signed [ROUND_W-1:0] round_t;

  function automatic round_t half_step(logic [4:0] amount);
    if (amount == '0) return '0;
    return round_t'(1) <<< (amount - 1'b1);
  endfunction

  terr_t terr_prev_s7;
  logic [4:0] timing_kp_s7;
  logic [4:0] timing_ki_s7;
  round_t timing_kp_half_s7;
  round_t timing_ki_half_s7;
  logic [4:0] timing_kp;
  logic [4:0] timing_ki;

  assign timing_kp = stage_shift(host_loops_cfg.timing_kp_shift, tag_q[6].stage);
  assign timing_ki = stage_shift(host_loops_cfg.timing_ki_shift, tag_q[6].stage);

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      terr_prev_s7 <= terr_q[tag_q[6].slot];
      timing_kp_s7 <= timing_kp;
      timing_ki_s7 <= timing_ki;
      timing_kp_half_s7 <= half_step(timing_kp);
      timing_ki_half_s7 <= half_step(timing_ki);
    end
  end

  // The carrier terms are zero on a sample that updates no loop, so the phase and frequency
  // sums need no select behind their adders.
  logic apply_s7;

  assign apply_s7 = tag_q[7].update && !tag_q[7].pad;

  // The timing loop applies the Gardner error of the symbol before. The next interpolation
  // would otherwise share its symbols with the error that moved it, which biases the lock
  // point by about the proportional gain in symbols.
  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      terr_prop_s8 <= terr_t'((round_t'(terr_prev_s7) + timing_kp_half_s7) >>> timing_kp_s7);
      terr_integ_s8 <= terr_t'((round_t'(terr_prev_s7) + timing_ki_half_s7) >>> timing_ki_s7);
      prop_s8 <= apply_s7 ? 32'(((48'(costas_s7)) <<< 16) >>> carrier_kp) : 32'sd0;
      integ_s8 <= apply_s7 ? 32'(((48'(costas_s7)) <<< 15) >>> carrier_ki) : 32'sd0;
      quad_s8 <= apply_s7 ? 32'(((48'(quad_error)) <<< 15) >>> host_loops_cfg.quad_shift) : 32'sd0;
      gain_step_s8 <= (GM_W + 2)'(((32'(amp_err_s7)) <<< 2) >>> host_loops_cfg.gain_shift);
      for (int k = 0; k < GAIN_PARTS; k++) begin
        gard_part_s8[k] <= (EN_W + GAIN_PART + 1)'(gard_s7) *
            (EN_W + GAIN_PART + 1)'(signed'({1'b0, gain_square[GAIN_PART*k+:GAIN_PART]}));
      end
      costas_s8 <= costas_s7;
    end
  end

  // STAGE 9: GARDNER ERROR TIMES GAIN SQUARED
  // The timing error is written a cycle after the other state. The next on-time sample of the
  // context, at least 20 cycles later, is the first to read it.
  logic signed [EN_W+GM_W+2:0] gard_prod_s9;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      gard_prod_s9 <= (((EN_W + GM_W + 3)'(gard_part_s8[3]) <<< (3 * GAIN_PART)) +
          ((EN_W + GM_W + 3)'(gard_part_s8[2]) <<< (2 * GAIN_PART))) +
          (((EN_W + GM_W + 3)'(gard_part_s8[1]) <<< GAIN_PART) + (EN_W + GM_W + 3)'(gard_part_s8[0]));
    end
  end

  // STAGE 9: STATE UPDATE
  terr_t gard_err;
  logic signed [TAUS_W+1:0] tau_sum;
  logic signed [TAUS_W+1:0] drift_sum;
  logic signed [GM_W+2:0] gm_sum;
  logic [31:0] theta_next;
  logic [31:0] freq_next;
  logic signed [TAUS_W-1:0] tau_next;
  logic signed [TAUS_W-1:0] drift_next;
  logic [GM_W-1:0] gm_next;

  always_comb begin
    if (gard_prod_s9 >>> (30 - TAU_FRAC) > (EN_W + GM_W + 3)'(1 << TAUS_W))
      gard_err = (TAUS_W + 2)'(1 << TAUS_W);
    else if (gard_prod_s9 >>> (30 - TAU_FRAC) < -(EN_W + GM_W + 3)'(1 << TAUS_W))
      gard_err = -(TAUS_W + 2)'(1 << TAUS_W);
    else gard_err = (TAUS_W + 2)'(gard_prod_s9 >>> (30 - TAU_FRAC));

    tau_sum = (TAUS_W + 2)'(tau_d[8]) + (TAUS_W + 2)'(drift_d[8]) + terr_prop_s8;
    drift_sum = (TAUS_W + 2)'(drift_d[8]) + terr_integ_s8;
    gm_sum = (GM_W + 3)'(signed'({1'b0, gm_d[8]})) + (GM_W + 3)'(gain_step_s8);

    theta_next = theta_d[8] + freq_d[8] + unsigned'(prop_s8);
    freq_next = freq_d[8] + unsigned'(integ_s8) + unsigned'(quad_s8);
    tau_next = tau_d[8];
    drift_next = drift_d[8];
    gm_next = gm_d[8];
    // padding leaves the loop filters unchanged
    if (tag_q[8].update && !tag_q[8].pad) begin
      tau_next = (tau_sum > (TAUS_W + 2)'(TAU_MAX)) ? TAU_MAX :
          (tau_sum < (TAUS_W + 2)'(TAU_MIN)) ? TAU_MIN : TAUS_W'(tau_sum);
      drift_next = (drift_sum > (TAUS_W + 2)'(1 << (TAU_FRAC - 2))) ? TAUS_W'(1 << (TAU_FRAC - 2)) :
          (drift_sum < -(TAUS_W + 2)'(1 << (TAU_FRAC - 2))) ? -TAUS_W'(1 << (TAU_FRAC - 2)) :
          TAUS_W'(drift_sum);
      gm_next = (gm_sum < signed'((GM_W + 3)'(GM_MIN))) ? GM_MIN :
          (gm_sum > signed'((GM_W + 3)'({GM_W{1'b1}}))) ? '1 : GM_W'(unsigned'(gm_sum));
    end
  end

  // CONTEXT STATE WRITES
  // The matched filter has removed acquisition's phase, frequency and fractional timing, so
  // the carrier NCO and the interpolator start from zero and only the gain comes from acq.
  logic [SLOTS-1:0][31:0] acq_freq_q;

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (plan_loops_arm_valid && plan_loops_arm_slot == SLOT_W'(s)) begin
        length_q[s] <= plan_loops_arm_length;
        rate_q[s]   <= plan_loops_arm_rate;
      end
      if (acq_loops_valid && load_slot == SLOT_W'(s)) begin
        acq_freq_q[s] <= unsigned'(acq_loops_result.freq);
        theta_q[s] <= '0;
        freq_q[s] <= '0;
        tau_q[s] <= '0;
        drift_q[s] <= '0;
        gm_q[s] <= {1'b0, acq_loops_result.gain.mant, 3'd0};
        gexp_q[s] <= acq_loops_result.gain.exponent;
        eprev_q[s] <= '0;
        terr_q[s] <= '0;
        line_q[s] <= '0;
        yprev_q[s] <= '0;
        ymid_q[s] <= '0;
      end else begin
        if (valid_q[1] && tag_q[1].slot == SLOT_W'(s)) begin
          line_q[s] <= line_t'({line_q[s][LINE-2:0], arrival});
        end
        if (valid_q[2] && tag_q[2].slot == SLOT_W'(s)) begin
          if (tag_q[2].strobe) yprev_q[s] <= {y_t'(sum_im >>> COEF_FRAC), y_t'(sum_re >>> COEF_FRAC)};
          else ymid_q[s] <= {y_t'(sum_im >>> COEF_FRAC), y_t'(sum_re >>> COEF_FRAC)};
        end
        if (valid_q[8] && tag_q[8].slot == SLOT_W'(s)) begin
          theta_q[s] <= theta_next;
          freq_q[s] <= freq_next;
          tau_q[s] <= tau_next;
          drift_q[s] <= drift_next;
          gm_q[s] <= gm_next;
          if (tag_q[8].update && !tag_q[8].pad) eprev_q[s] <= costas_s8;
        end
        if (valid_q[9] && tag_q[9].slot == SLOT_W'(s) && tag_q[9].update && !tag_q[9].pad) begin
          terr_q[s] <= gard_err;
        end
      end
    end
  end

  // FREQUENCY REPORT
  // acquisition's frequency plus the carrier integrator
  logic [31:0] report_freq;
  logic [31:0] acq_freq_s8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) acq_freq_s8 <= acq_freq_q[tag_q[7].slot];
  end

  assign report_freq = acq_freq_s8 + freq_next;

  jh_loops_report #(
      .PIPE(PIPE)
  ) u_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (valid_q[8] && tag_q[8].last),
      .in_slot           (tag_q[8].slot),
      .in_freq           (report_freq),
      .in_rate           (rate_q[tag_q[8].slot]),
      .loops_report_valid(loops_report_valid),
      .loops_report_end  (loops_report_end)
  );

endmodule
