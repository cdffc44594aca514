// Loop filters of one loop engine: timing, carrier and gain state of its contexts.
module jh_loops_update
  import jh_pkg::*;
  import jh_loops_pkg::*;
(
    input logic clk,

    input logic                     issue_valid,
    input logic        [SLOT_W-1:0] issue_slot,
    input logic                     load_valid,
    input logic        [SLOT_W-1:0] load_slot,
    input logic signed [FREQ_W-1:0] load_freq,
    input jh_ufloat_t               load_gain,

    // each part of the engine reads the stages it works in, and the stage boundaries are
    // decided in the engine
    // verilator lint_off UNUSEDSIGNAL
    input logic           [ ENGINE_STAGES-1:0] valid_q,
    input engine_tag_t    [ ENGINE_STAGES-1:0] tag_q,
    input jh_cfg_loops_t                       host_loops_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input jh_loop_gains_t [SLOTS_PER_PIPE-1:0] slot_gains,      // stage 0 shifts, fixed at arming

    input engine_error_t error_s7,

    output logic        [             31:0] theta_s0,
    output logic signed [ENGINE_TAUS_W-1:0] tau_s0,
    output logic        [  ENGINE_GM_W-1:0] gm_s1,
    output logic signed [     UF_EXP_W-1:0] gexp_s4,
    output logic signed [     UF_EXP_W-1:0] gexp_s5,
    output logic        [             31:0] report_freq  // stage 8
);
  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int TAU_FRAC = ENGINE_TAU_FRAC;
  localparam int TAUS_W = ENGINE_TAUS_W;
  localparam int GM_W = ENGINE_GM_W;
  localparam int EN_W = ENGINE_EN_W;
  localparam logic signed [TAUS_W-1:0] TAU_MAX = TAUS_W'((2 << TAU_FRAC) - 1);
  localparam logic signed [TAUS_W-1:0] TAU_MIN = -TAUS_W'(2 << TAU_FRAC);
  localparam logic [GM_W-1:0] GM_MIN = GM_W'(1 << 13);

  typedef logic signed [TAUS_W-1:0] tau_t;
  typedef logic signed [TAUS_W+1:0] terr_t;
  typedef logic signed [UF_EXP_W-1:0] gexp_t;

  // CONTEXT STATE
  logic [SLOTS-1:0][31:0] theta_q;
  logic [SLOTS-1:0][31:0] freq_q;
  tau_t [SLOTS-1:0] tau_q;
  tau_t [SLOTS-1:0] drift_q;
  logic [SLOTS-1:0][GM_W-1:0] gm_q;
  gexp_t [SLOTS-1:0] gexp_q;
  terr_t [SLOTS-1:0] terr_q;  // Gardner error of the previous symbol

  // STAGE 0: STATE SNAPSHOT
  logic [31:0] freq_s0;
  logic signed [TAUS_W-1:0] drift_s0;
  logic [GM_W-1:0] gm_s0;
  logic signed [UF_EXP_W-1:0] gexp_s0;

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      theta_s0 <= theta_q[issue_slot];
      freq_s0 <= freq_q[issue_slot];
      tau_s0 <= tau_q[issue_slot];
      drift_s0 <= drift_q[issue_slot];
      gm_s0 <= gm_q[issue_slot];
      gexp_s0 <= gexp_q[issue_slot];
    end
  end

  // STAGE 1: GAIN SQUARED
  logic [GM_W+1:0] gm2_s1;

  always_ff @(posedge clk) begin
    if (valid_q[0]) gm2_s1 <= (GM_W + 2)'((2 * GM_W)'(gm_s0) * (2 * GM_W)'(gm_s0) >> 14);
  end

  // snapshot fields needed after stage 0
  logic [31:0] theta_d[8:1];
  logic [31:0] freq_d[8:1];
  logic signed [TAUS_W-1:0] tau_d[8:1];
  logic signed [TAUS_W-1:0] drift_d[8:1];
  logic [GM_W-1:0] gm_d[8:1];
  logic signed [UF_EXP_W-1:0] gexp_d[5:1];
  logic [GM_W+1:0] gm2_d[7:2];

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      theta_d[1] <= theta_s0;
      freq_d[1] <= freq_s0;
      tau_d[1] <= tau_s0;
      drift_d[1] <= drift_s0;
      gm_d[1] <= gm_s0;
      gexp_d[1] <= gexp_s0;
    end
    if (valid_q[1]) gm2_d[2] <= gm2_s1;
    for (int unsigned i = 2; i <= 8; i++) begin
      if (valid_q[i-1]) begin
        theta_d[i] <= theta_d[i-1];
        freq_d[i] <= freq_d[i-1];
        tau_d[i] <= tau_d[i-1];
        drift_d[i] <= drift_d[i-1];
        gm_d[i] <= gm_d[i-1];
      end
    end
    for (int unsigned i = 2; i <= 5; i++) begin
      if (valid_q[i-1]) gexp_d[i] <= gexp_d[i-1];
    end
    for (int unsigned i = 3; i <= 7; i++) begin
      if (valid_q[i-1]) gm2_d[i] <= gm2_d[i-1];
    end
  end

  assign gm_s1   = gm_d[1];
  assign gexp_s4 = gexp_d[4];
  assign gexp_s5 = gexp_d[5];

  // STAGE 7: SHIFTS OF THE SYMBOL'S STAGE
  // Stage s adds s to the proportional shifts and the timing integral shift, and 2 s to the
  // carrier integral shift. The shifts are formed a stage ahead of the shifters they drive.
  function automatic logic [4:0] stage_shift(logic [4:0] base, logic [1:0] stage, logic twice);
    logic [6:0] sum;
    sum = 7'(base) + (twice ? 7'({stage, 1'b0}) : 7'(stage));
    return (sum > 7'd31) ? 5'd31 : sum[4:0];
  endfunction

  jh_loop_gains_t gains_s6;
  logic [4:0] carrier_kp_s7;
  logic [4:0] carrier_ki_s7;

  assign gains_s6 = slot_gains[tag_q[6].slot];

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      carrier_kp_s7 <= stage_shift(gains_s6.carrier_kp, tag_q[6].stage, 1'b0);
      carrier_ki_s7 <= stage_shift(gains_s6.carrier_ki, tag_q[6].stage, 1'b1);
    end
  end

  // STAGE 8: LOOP TERMS
  logic signed [31:0] prop_s8;
  logic signed [31:0] integ_s8;
  logic signed [31:0] quad_s8;
  logic signed [GM_W+1:0] gain_step_s8;
  localparam int GAIN_PART = 5;  // gain squared taken five bits at a time
  localparam int GAIN_PARTS = 4;
  logic signed [EN_W+GAIN_PART:0] gard_part_s8[GAIN_PARTS];  // Gardner error times gain squared, by part
  logic [GAIN_PARTS*GAIN_PART-1:0] gain_square;

  assign gain_square = (GAIN_PARTS * GAIN_PART)'(gm2_d[7]);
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

  assign timing_kp = stage_shift(gains_s6.timing_kp, tag_q[6].stage, 1'b0);
  assign timing_ki = stage_shift(gains_s6.timing_ki, tag_q[6].stage, 1'b0);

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
      prop_s8 <= apply_s7 ? 32'(((48'(error_s7.costas)) <<< 16) >>> carrier_kp_s7) : 32'sd0;
      integ_s8 <= apply_s7 ? 32'(((48'(error_s7.costas)) <<< 15) >>> carrier_ki_s7) : 32'sd0;
      quad_s8 <= apply_s7 ? 32'(((48'(error_s7.quad)) <<< 15) >>> host_loops_cfg.quad_shift) : 32'sd0;
      gain_step_s8 <= (GM_W + 2)'(((32'(error_s7.amplitude)) <<< 2) >>> host_loops_cfg.gain_shift);
      for (int k = 0; k < GAIN_PARTS; k++) begin
        gard_part_s8[k] <= (EN_W + GAIN_PART + 1)'(error_s7.gardner) *
            (EN_W + GAIN_PART + 1)'(signed'({1'b0, gain_square[GAIN_PART*k+:GAIN_PART]}));
      end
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
      if (load_valid && load_slot == SLOT_W'(s)) begin
        acq_freq_q[s] <= unsigned'(load_freq);
        theta_q[s] <= '0;
        freq_q[s] <= '0;
        tau_q[s] <= '0;
        drift_q[s] <= '0;
        gm_q[s] <= {1'b0, load_gain.mant, 3'd0};
        gexp_q[s] <= load_gain.exponent;
        terr_q[s] <= '0;
      end else begin
        if (valid_q[8] && tag_q[8].slot == SLOT_W'(s)) begin
          theta_q[s] <= theta_next;
          freq_q[s] <= freq_next;
          tau_q[s] <= tau_next;
          drift_q[s] <= drift_next;
          gm_q[s] <= gm_next;
        end
        if (valid_q[9] && tag_q[9].slot == SLOT_W'(s) && tag_q[9].update && !tag_q[9].pad) begin
          terr_q[s] <= gard_err;
        end
      end
    end
  end

  // FREQUENCY REPORT
  // acquisition's frequency plus the carrier integrator
  logic [31:0] acq_freq_s8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) acq_freq_s8 <= acq_freq_q[tag_q[7].slot];
  end

  assign report_freq = acq_freq_s8 + freq_next;

endmodule
