// Front: DC removal, wideband power, gain control and digital gain compensation.
module jh_front
  import jh_pkg::*;
(
    input logic clk,
    // The bound checker samples both resets.
    /* verilator lint_off SYNCASYNCNET */
    input logic sys_rst_n,
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic dp_hold,

    input jh_adc_pair_t               adc_front_pair,
    input logic          [TICK_W-1:0] plan_front_tick,
    input logic                       select_front_active,
    input jh_cfg_front_t              host_front_cfg,

    output logic                          front_chan_valid,
    output jh_front_pair_t                front_chan_pair,
    output logic             [GAIN_W-1:0] front_amp_gain,
    output jh_front_status_t              front_host_status
);

  localparam int SAMPLE_FRAC = 4;  // fraction bits kept after DC removal
  localparam int SAMPLE_W = ADC_W + 2 + SAMPLE_FRAC;
  localparam int DC_FRAC = 24;
  localparam logic [4:0] DC_SHIFT_MAX = 5'd24;  // larger register values act as this
  localparam int DC_W = ADC_W + 2 + DC_FRAC;
  localparam int START_CYCLES = 64;  // gain history and DC removal pipeline known
  localparam int START_W = $clog2(START_CYCLES + 1);
  localparam logic [START_W-1:0] START_DONE = START_W'(START_CYCLES);

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } sample_cplx_t;

  // INPUT REGISTER
  // The ADC runs through reset, so the samples carry no valid of their own. The start counter
  // holds the output invalid until the gain history behind the compensation is known.
  jh_adc_pair_t in_pair_q;
  logic [TICK_W-1:0] in_tick_q;
  logic [START_W-1:0] start_q;
  logic in_valid_q;

  always_ff @(posedge clk) begin
    in_pair_q <= adc_front_pair;
    in_tick_q <= plan_front_tick;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      in_valid_q <= 1'b0;
    end else begin
      if (start_q != START_DONE) begin
        start_q <= start_q + 1'b1;
      end
      in_valid_q <= (start_q == START_DONE);
    end
  end

  // CLIP DETECTION
  logic [1:0] in_clips;

  function automatic logic is_clip(jh_adc_cplx_t sample);
    localparam logic signed [ADC_W-1:0] CodeMax = ADC_W'((1 << (ADC_W - 1)) - 1);
    localparam logic signed [ADC_W-1:0] CodeMin = ADC_W'(1 << (ADC_W - 1));
    return (sample.re == CodeMax) || (sample.re == CodeMin) || (sample.im == CodeMax)
        || (sample.im == CodeMin);
  endfunction

  assign in_clips = {1'b0, is_clip(in_pair_q.s0)} + {1'b0, is_clip(in_pair_q.s1)};

  // DC REMOVAL
  // One leaky integrator per rail takes both samples of a cycle, so its leak is 2^-shift per
  // sample. A shift of zero holds the estimate and both terms at zero and passes the samples
  // unchanged. The estimate never holds: under back-to-back apertures it would never update. Its
  // notch at the centre of bin 0 is kept harmless by a time constant long against any burst
  // instead.
  // The input term and the leak are formed in registers a cycle ahead of the estimate, so the
  // recursion is a single two-operand add. The input term then lags the samples by two cycles
  // and the leak acts on the estimate of the cycle before. The leak register takes the new
  // estimate already shifted, so the term's subtract starts at flops and the shift's select
  // settles while the estimate's add ripples.
  localparam int DC_SHIFT_COPIES = 4;  // two rails, two shifted terms
  localparam logic [4:0] DC_SHIFT_MIN = 5'd2;  // 1 acts as this, being undamped with the lag

  logic dc_enable;
  logic [4:0] dc_shift;
  logic signed [DC_W-1:0] dc_re_q;
  logic signed [DC_W-1:0] dc_im_q;
  logic signed [DC_W-1:0] dc_re_next;
  logic signed [DC_W-1:0] dc_im_next;
  logic signed [DC_W-1:0] dc_leak_re_q;
  logic signed [DC_W-1:0] dc_leak_im_q;
  logic signed [DC_W-1:0] dc_input_re_q;
  logic signed [DC_W-1:0] dc_input_im_q;
  logic signed [DC_W-1:0] dc_term_re_q;
  logic signed [DC_W-1:0] dc_term_im_q;

  function automatic logic signed [DC_W-1:0] input_term(
      logic signed [ADC_W-1:0] first, logic signed [ADC_W-1:0] second, logic [4:0] shift);
    return ((DC_W'(first) + DC_W'(second)) <<< DC_FRAC) >>> shift;
  endfunction

  function automatic logic signed [DC_W-1:0] leak_term(logic signed [DC_W-1:0] estimate,
                                                       logic [4:0] shift);
    return (estimate <<< 1) >>> shift;
  endfunction

  // SHIFT COPIES
  // The clamped shift is registered so that the term paths start at a flop. Each rail's terms
  // have copies of the shift of their own, because a single register drives well over a hundred
  // loads and misses the clock. The attribute keeps synthesis from joining them.
  (* keep *) logic [DC_SHIFT_COPIES-1:0][4:0] dc_shift_copy;

  always_comb begin
    if (host_front_cfg.dc_shift > DC_SHIFT_MAX) begin
      dc_shift = DC_SHIFT_MAX;
    end else if (host_front_cfg.dc_shift == 5'd1) begin
      dc_shift = DC_SHIFT_MIN;
    end else begin
      dc_shift = host_front_cfg.dc_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_enable <= 1'b0;
      dc_shift_copy <= '0;
    end else begin
      dc_enable <= (host_front_cfg.dc_shift != '0);
      for (int copy = 0; copy < DC_SHIFT_COPIES; copy++) begin
        dc_shift_copy[copy] <= dc_shift;
      end
    end
  end

  // TERMS AND ESTIMATE
  assign dc_re_next = dc_re_q + dc_term_re_q;
  assign dc_im_next = dc_im_q + dc_term_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_input_re_q <= '0;
      dc_input_im_q <= '0;
      dc_term_re_q <= '0;
      dc_term_im_q <= '0;
      dc_re_q <= '0;
      dc_im_q <= '0;
      dc_leak_re_q <= '0;
      dc_leak_im_q <= '0;
    end else if (!dc_enable) begin
      dc_input_re_q <= '0;
      dc_input_im_q <= '0;
      dc_term_re_q <= '0;
      dc_term_im_q <= '0;
      dc_re_q <= '0;
      dc_im_q <= '0;
      dc_leak_re_q <= '0;
      dc_leak_im_q <= '0;
    end else if (in_valid_q) begin
      dc_input_re_q <= input_term(in_pair_q.s0.re, in_pair_q.s1.re, dc_shift_copy[0]);
      dc_input_im_q <= input_term(in_pair_q.s0.im, in_pair_q.s1.im, dc_shift_copy[2]);
      dc_term_re_q <= dc_input_re_q - dc_leak_re_q;
      dc_term_im_q <= dc_input_im_q - dc_leak_im_q;
      dc_re_q <= dc_re_next;
      dc_im_q <= dc_im_next;
      dc_leak_re_q <= leak_term(dc_re_next, dc_shift_copy[1]);
      dc_leak_im_q <= leak_term(dc_im_next, dc_shift_copy[3]);
    end
  end

  function automatic logic signed [SAMPLE_W-1:0] remove_dc(logic signed [ADC_W-1:0] sample,
                                                           logic signed [DC_W-1:0] estimate);
    return (SAMPLE_W'(sample) <<< SAMPLE_FRAC) - SAMPLE_W'(estimate >>> (DC_FRAC - SAMPLE_FRAC));
  endfunction

  logic dc_valid_q;
  sample_cplx_t [1:0] dc_pair_q;
  logic [TICK_W-1:0] dc_tick_q;
  logic [1:0] dc_clips_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_valid_q <= 1'b0;
    end else begin
      dc_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    dc_pair_q[0].re <= remove_dc(in_pair_q.s0.re, dc_re_q);
    dc_pair_q[0].im <= remove_dc(in_pair_q.s0.im, dc_im_q);
    dc_pair_q[1].re <= remove_dc(in_pair_q.s1.re, dc_re_q);
    dc_pair_q[1].im <= remove_dc(in_pair_q.s1.im, dc_im_q);
    dc_tick_q <= in_tick_q;
    dc_clips_q <= in_clips;
  end

  // GAIN CONTROL
  logic [GAIN_W-1:0] agc_gain;
  logic [1:0][1:0][SAMPLE_W-1:0] dc_pair_bits;

  always_comb begin
    for (int sample = 0; sample < 2; sample ++) begin
      dc_pair_bits[sample][0] = $unsigned(dc_pair_q[sample].re);
      dc_pair_bits[sample][1] = $unsigned(dc_pair_q[sample].im);
    end
  end

  jh_front_agc #(
      .SAMPLE_W   (SAMPLE_W),
      .SAMPLE_FRAC(SAMPLE_FRAC)
  ) u_agc (
      .clk                (clk),
      .sys_rst_n          (sys_rst_n),
      .rst_n              (rst_n),
      .dp_hold            (dp_hold),
      .host_front_cfg     (host_front_cfg),
      .select_front_active(select_front_active),
      .dc_valid           (dc_valid_q),
      .dc_pair            (dc_pair_bits),
      .dc_clips           (dc_clips_q),
      .agc_gain           (agc_gain),
      .front_host_status  (front_host_status)
  );

  assign front_amp_gain = agc_gain;

  // COMPENSATION
  jh_front_comp #(
      .SAMPLE_W   (SAMPLE_W),
      .SAMPLE_FRAC(SAMPLE_FRAC)
  ) u_comp (
      .clk             (clk),
      .rst_n           (rst_n),
      .amp_gain        (agc_gain),
      .amp_latency     (host_front_cfg.amp_latency),
      .gain_ref        (host_front_cfg.gain_ref),
      .dc_valid        (dc_valid_q),
      .dc_pair         (dc_pair_bits),
      .dc_tick         (dc_tick_q),
      .front_chan_valid(front_chan_valid),
      .front_chan_pair (front_chan_pair)
  );

endmodule
