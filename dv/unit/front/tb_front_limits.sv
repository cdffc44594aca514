`timescale 1ns / 1ps
// Front testbench for the configuration limits: gain limits, saturating counts and the longest window.
module tb_front_limits;
  import jh_pkg::*;

  localparam int SETTLE_CYCLES = 200;
  localparam int FULL_SCALE = 2047;
  localparam int CLIP_CYCLES = 140000;  // two windows of 2^16 cycles at two clips a cycle
  localparam int DECAY_CYCLES = 70000;  // past the 16-bit hold count
  localparam int LONG_WINDOW_CYCLES = 100000;

  logic clk = 1'b0;
  logic sys_rst_n;
  logic rst_n;
  jh_adc_pair_t adc_front_pair;
  logic [TICK_W-1:0] plan_front_tick;
  logic select_front_active;
  jh_cfg_front_t cfg;
  logic front_chan_valid;
  jh_front_pair_t front_chan_pair;
  logic [GAIN_W-1:0] front_amp_gain;
  jh_front_status_t front_host_status;
  int errors = 0;

  always #1.5 clk = !clk;

  jh_front u_dut (
      .clk                (clk),
      .sys_rst_n          (sys_rst_n),
      .rst_n              (rst_n),
      .dp_hold            (!rst_n),
      .adc_front_pair     (adc_front_pair),
      .plan_front_tick    (plan_front_tick),
      .select_front_active(select_front_active),
      .host_front_cfg     (cfg),
      .front_chan_valid   (front_chan_valid),
      .front_chan_pair    (front_chan_pair),
      .front_amp_gain     (front_amp_gain),
      .front_host_status  (front_host_status)
  );

  always @(posedge clk) plan_front_tick <= plan_front_tick + TICK_W'(2);

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  function automatic jh_adc_pair_t constant_pair(int re, int im);
    jh_adc_pair_t pair;
    pair.s0.re = ADC_W'(re);
    pair.s0.im = ADC_W'(im);
    pair.s1.re = ADC_W'(re);
    pair.s1.im = ADC_W'(im);
    return pair;
  endfunction

  // DEFAULTS AND RESET
  task automatic restart(input jh_cfg_front_t settings);
    cfg = settings;
    sys_rst_n = 1'b0;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    sys_rst_n <= 1'b1;
    rst_n <= 1'b1;
  endtask

  function automatic jh_cfg_front_t defaults();
    jh_cfg_front_t settings;
    settings.agc_enable = 1'b0;
    settings.gain_manual = 10'd512;
    settings.gain_min = 10'd0;
    settings.gain_max = 10'd1023;
    settings.gain_ref = 10'd512;
    settings.amp_latency = 6'd4;
    settings.dc_shift = 5'd9;
    settings.window_log2 = 5'd6;
    settings.attack_power = 16'd0;
    settings.attack_clips = 8'd0;
    settings.attack_step = 8'd96;
    settings.decay_step = 4'd15;
    settings.decay_interval = 16'd32;
    settings.hold_cycles = 16'd512;
    settings.target_power = 16'd320;
    return settings;
  endfunction

  // ATTACK AT THE MINIMUM GAIN
  // A clipping input attacks again and again, and the gain word stops exactly at the minimum.
  task automatic check_attack_floor();
    jh_cfg_front_t settings = defaults();
    settings.agc_enable = 1'b1;
    settings.gain_min = 10'd450;
    settings.gain_max = 10'd600;
    settings.attack_clips = 8'd4;
    adc_front_pair = constant_pair(FULL_SCALE, -FULL_SCALE - 1);
    restart(settings);
    repeat (4000) begin
      @(posedge clk);
      if (front_amp_gain < settings.gain_min || front_amp_gain > settings.gain_max)
        fail($sformatf("attack: gain %0d outside %0d to %0d", front_amp_gain, settings.gain_min,
                       settings.gain_max));
    end
    if (front_amp_gain != settings.gain_min)
      fail($sformatf("attack: gain %0d, expected the minimum %0d", front_amp_gain,
                     settings.gain_min));
    if (front_host_status.attack_count < 16'd3)
      fail($sformatf("attack: %0d attacks counted", front_host_status.attack_count));
  endtask

  // CLIP COUNT SATURATION
  // With both attacks and the decay off, a clipping input fills two long windows, and the clip
  // count stops at all ones instead of wrapping.
  task automatic check_clip_saturation();
    jh_cfg_front_t settings = defaults();
    logic [15:0] clips_before = '0;
    settings.agc_enable = 1'b1;
    settings.target_power = 16'hFFFF;
    settings.window_log2 = 5'd16;
    adc_front_pair = constant_pair(FULL_SCALE, -FULL_SCALE - 1);
    restart(settings);
    repeat (CLIP_CYCLES) begin
      @(posedge clk);
      if (front_host_status.clip_count < clips_before)
        fail($sformatf("clips: count fell from %0d to %0d", clips_before,
                       front_host_status.clip_count));
      clips_before = front_host_status.clip_count;
    end
    if (front_host_status.clip_count != 16'hFFFF)
      fail($sformatf("clips: count %0d, expected saturation", front_host_status.clip_count));
    if (front_amp_gain != 10'd512) fail($sformatf("clips: gain moved to %0d", front_amp_gain));
  endtask

  // DECAY TO THE MAXIMUM GAIN
  // A silent input decays the gain word in steps that end exactly at the maximum, where it stays
  // after the hold count has reached all ones.
  task automatic check_decay_ceiling();
    jh_cfg_front_t settings = defaults();
    logic [GAIN_W-1:0] previous;
    settings.agc_enable = 1'b1;
    settings.gain_max = 10'd530;
    adc_front_pair = constant_pair(0, 0);
    restart(settings);
    previous = front_amp_gain;
    repeat (DECAY_CYCLES) begin
      @(posedge clk);
      if (front_amp_gain != previous && front_amp_gain != previous + GAIN_W'(settings.decay_step)
          && front_amp_gain != settings.gain_max)
        fail($sformatf("decay: gain went from %0d to %0d", previous, front_amp_gain));
      if (front_amp_gain > settings.gain_max)
        fail($sformatf("decay: gain %0d above the maximum %0d", front_amp_gain, settings.gain_max));
      previous = front_amp_gain;
    end
    if (front_amp_gain != settings.gain_max)
      fail($sformatf("decay: gain %0d, expected the maximum %0d", front_amp_gain,
                     settings.gain_max));
    if (front_host_status.attack_count != '0) fail("decay: attack counted on a silent input");
  endtask

  // LONGEST WINDOW
  // A window field of 31 selects the longest window the front measures, so no window power is
  // produced in the first LONG_WINDOW_CYCLES cycles. A field taken modulo a shorter width would
  // end a window within them.
  task automatic check_long_window();
    jh_cfg_front_t settings = defaults();
    logic [15:0] power_at_reset;
    settings.window_log2 = 5'd31;
    adc_front_pair = constant_pair(1000, 1000);
    restart(settings);
    @(posedge clk);
    power_at_reset = front_host_status.window_power;
    repeat (LONG_WINDOW_CYCLES) begin
      @(posedge clk);
      if (front_host_status.window_power != power_at_reset) begin
        fail($sformatf("long window: power %0d after %0d cycles", front_host_status.window_power,
                       LONG_WINDOW_CYCLES));
        break;
      end
    end
  endtask

  // DC RECURSION
  // With the gain at unity and GAIN_REF at 512 the front's output is the DC-removed sample
  // rounded half up to a whole ADC step, so every output sample is checked exactly against the
  // recursion of the specification. The input steps its DC under shifts of 24, 2, 1 and 31,
  // changes the shift in mid-run and from cycle to cycle, turns removal off and on, and drives a
  // full-scale square wave at the resonance of a shift of 2.
  localparam int DC_CYCLES = 9000;
  localparam int DC_FRAC = 24;
  localparam int DC_OUT_FRAC = 4;  // the DC-removed samples keep 1/16 ADC step

  typedef struct {
    int first;
    int shift;
    int dc_re;
    int dc_im;
    logic square;  // a full-scale square wave of 8 cycles instead of the DC
  } dc_segment_t;

  function automatic int dc_shift_acting(int shift);
    if (shift > 24) return 24;
    if (shift == 1) return 2;
    return shift;
  endfunction

  task automatic check_dc_recursion();
    jh_cfg_front_t settings = defaults();
    dc_segment_t segments[$];
    int shifts[DC_CYCLES];
    int samples[DC_CYCLES][2][2];  // cycle, sample, rail
    int outputs[DC_CYCLES][2][2];
    logic output_seen[DC_CYCLES];
    longint estimate[2][DC_CYCLES+1];
    logic [TICK_W-1:0] first_tick;
    int segment = 0;
    int first_valid = -1;
    int checked = 0;
    int mismatches = 0;
    longint peak = 0;

    segments.push_back('{first: 0, shift: 24, dc_re: 1500, dc_im: -1700, square: 1'b0});
    segments.push_back('{first: 2500, shift: 24, dc_re: -2000, dc_im: 1900, square: 1'b0});
    segments.push_back('{first: 4000, shift: 2, dc_re: -2000, dc_im: 1900, square: 1'b0});
    segments.push_back('{first: 4100, shift: 2, dc_re: 700, dc_im: -300, square: 1'b0});
    segments.push_back('{first: 4300, shift: 2, dc_re: 0, dc_im: 0, square: 1'b1});
    segments.push_back('{first: 4600, shift: 1, dc_re: -1200, dc_im: 900, square: 1'b0});
    segments.push_back('{first: 4800, shift: 6, dc_re: 400, dc_im: 1000, square: 1'b0});
    segments.push_back('{first: 5200, shift: 0, dc_re: -600, dc_im: 250, square: 1'b0});
    segments.push_back('{first: 5300, shift: 3, dc_re: -600, dc_im: 250, square: 1'b0});
    // a shift of -1 takes a new shift every cycle
    segments.push_back('{first: 5600, shift: -1, dc_re: 300, dc_im: -800, square: 1'b0});
    segments.push_back('{first: 5700, shift: 31, dc_re: 1800, dc_im: -1500, square: 1'b0});
    segments.push_back('{first: 8000, shift: 9, dc_re: -100, dc_im: 50, square: 1'b0});

    settings.dc_shift = 5'd24;
    adc_front_pair = constant_pair(0, 0);
    restart(settings);

    // DRIVE
    for (int cycle = 0; cycle < DC_CYCLES; cycle++) begin
      int shift;
      int square_level;
      jh_adc_pair_t pair;
      @(negedge clk);
      if (segment + 1 < segments.size() && cycle >= segments[segment+1].first) segment++;
      shift = segments[segment].shift;
      if (shift < 0) shift = (cycle * 7 + cycle / 3) % 26;
      square_level = ((cycle / 4) % 2 == 0) ? 2047 : -2048;
      for (int sample = 0; sample < 2; sample++) begin
        int ripple;
        ripple = ((cycle * 5 + sample * 3) % 11) - 5;
        if (segments[segment].square) begin
          samples[cycle][sample][0] = square_level;
          samples[cycle][sample][1] = (sample == 0) ? -square_level - 1 : ripple;
        end else begin
          samples[cycle][sample][0] = segments[segment].dc_re + ripple;
          samples[cycle][sample][1] = segments[segment].dc_im - ripple * sample;
        end
      end
      pair.s0.re = ADC_W'(samples[cycle][0][0]);
      pair.s0.im = ADC_W'(samples[cycle][0][1]);
      pair.s1.re = ADC_W'(samples[cycle][1][0]);
      pair.s1.im = ADC_W'(samples[cycle][1][1]);
      adc_front_pair = pair;
      cfg.dc_shift = 5'(shift);
      shifts[cycle] = shift;
      if (cycle == 0) first_tick = plan_front_tick;
      output_seen[cycle] = 1'b0;

      // outputs of earlier cycles, named by their tick
      if (front_chan_valid) begin
        int source;
        source = int'(front_chan_pair.tick - first_tick) / 2;
        if (source < 0 || source >= cycle) begin
          fail($sformatf("dc: output tick %0d of no driven cycle", front_chan_pair.tick));
        end else begin
          output_seen[source] = 1'b1;
          outputs[source][0][0] = int'(front_chan_pair.s0.re);
          outputs[source][0][1] = int'(front_chan_pair.s0.im);
          outputs[source][1][0] = int'(front_chan_pair.s1.re);
          outputs[source][1][1] = int'(front_chan_pair.s1.im);
          if (first_valid < 0) first_valid = source;
        end
      end
    end

    // MODEL
    // E(k+1) = E(k) + floor(2^24 (x0(k-2) + x1(k-2)) / 2^s) - floor(2 E(k-1) / 2^s), both terms
    // with the shift of cycle k-2. E is zero up to the first valid cycle, and samples before it
    // count as zero.
    if (first_valid < 0) begin
      fail("dc: no valid output");
      return;
    end
    for (int rail = 0; rail < 2; rail++) begin
      for (int k = 0; k <= first_valid; k++) estimate[rail][k] = 0;
      for (int k = first_valid; k < DC_CYCLES; k++) begin
        longint input_term;
        longint leak;
        input_term = 0;
        leak = 0;
        if (k - 2 >= first_valid && shifts[k-2] != 0) begin
          input_term = longint'(samples[k-2][0][rail] + samples[k-2][1][rail])
              <<< (DC_FRAC - dc_shift_acting(shifts[k-2]));
        end
        if (k - 2 >= 0 && shifts[k-2] != 0) begin
          leak = (2 * estimate[rail][k-1]) >>> dc_shift_acting(shifts[k-2]);
        end
        if (shifts[k] == 0) estimate[rail][k+1] = 0;
        else if (k - 1 >= 0 && shifts[k-1] == 0) estimate[rail][k+1] = estimate[rail][k];
        else estimate[rail][k+1] = estimate[rail][k] + input_term - leak;
        if (estimate[rail][k+1] > peak) peak = estimate[rail][k+1];
        if (-estimate[rail][k+1] > peak) peak = -estimate[rail][k+1];
      end
    end

    // COMPARE
    for (int k = first_valid; k < DC_CYCLES - 8; k++) begin
      if (!output_seen[k]) begin
        fail($sformatf("dc: no output for cycle %0d", k));
        continue;
      end
      for (int sample = 0; sample < 2; sample++) begin
        for (int rail = 0; rail < 2; rail++) begin
          longint removed;
          int want;
          removed = (longint'(samples[k][sample][rail]) <<< DC_OUT_FRAC)
              - (estimate[rail][k] >>> (DC_FRAC - DC_OUT_FRAC));
          want = int'((removed + (1 <<< (DC_OUT_FRAC - 1))) >>> DC_OUT_FRAC);
          checked++;
          if (outputs[k][sample][rail] != want) begin
            mismatches++;
            fail($sformatf("dc: cycle %0d shift %0d sample %0d rail %0d: got %0d, model %0d",
                           k, shifts[k], sample, rail, outputs[k][sample][rail], want));
          end
        end
      end
    end
    $display("dc recursion: %0d samples checked from cycle %0d, %0d mismatches, peak estimate %.1f",
             checked, first_valid, mismatches, real'(peak) / real'(longint'(1) <<< DC_FRAC));
  endtask

  initial begin
    select_front_active = 1'b0;
    plan_front_tick = '0;
    check_attack_floor();
    check_clip_saturation();
    check_decay_ceiling();
    check_long_window();
    check_dc_recursion();
    repeat (SETTLE_CYCLES) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
