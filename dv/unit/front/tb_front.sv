`timescale 1ns / 1ps
// Front testbench: amplifier and ADC model, compensation, DC removal, power and gain control.
module tb_front;
  import jh_pkg::*;

  localparam int MAX_CYCLES = 16384;
  localparam real INPUT_FRAC = 256.0;
  localparam real SAMPLE_TOLERANCE = 1.0;  // LSB per rail, plus a tenth of the factor
  localparam real LEVEL_TOLERANCE_DB = 0.1;
  localparam int RESET_RECOVERY = 1200;  // model and front DC estimates both start from zero
  int level_span = 64;  // a variable, so the simulator builds the loops over it as loops
  localparam int LEVEL_QUIET = 600;  // DC estimate transient after an input level change
  localparam int DC_SPAN = 768;  // a whole number of tone periods
  localparam real DC_TOLERANCE = 0.25;
  localparam int POWER_TOLERANCE = 2;  // 1/16 dB
  localparam real TONE_TOLERANCE = 0.005;  // relative, tone over one period after a reset
  localparam int TONE_MIN_WINDOWS = 500;  // per reset

  logic clk = 1'b0;
  logic sys_rst_n;
  logic rst_n;
  logic dp_hold;
  jh_adc_pair_t adc_front_pair;
  logic [TICK_W-1:0] plan_front_tick;
  logic select_front_active;
  jh_cfg_front_t cfg;
  logic front_chan_valid;
  jh_front_pair_t front_chan_pair;
  logic [GAIN_W-1:0] front_amp_gain;
  jh_front_status_t front_host_status;

  always #1.5 clk = !clk;

  jh_front u_dut (
      .clk                (clk),
      .sys_rst_n          (sys_rst_n),
      .rst_n              (rst_n),
      .dp_hold            (dp_hold),
      .adc_front_pair     (adc_front_pair),
      .plan_front_tick    (plan_front_tick),
      .select_front_active(select_front_active),
      .host_front_cfg     (cfg),
      .front_chan_valid   (front_chan_valid),
      .front_chan_pair    (front_chan_pair),
      .front_amp_gain     (front_amp_gain),
      .front_host_status  (front_host_status)
  );

  // SCHEDULE AND INPUT
  int schedule[string];
  logic [95:0] input_words[MAX_CYCLES];
  string outdir;
  int amp_latency = 5;  // +amp_latency=N
  int catch_limit;
  int settle_limit;
  int cycles;
  int errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  function automatic real input_part(int cycle, int sample, int part);
    logic [23:0] word;
    word = input_words[cycle][24*(2*sample+part)+:24];
    return real'($signed(word)) / INPUT_FRAC;
  endfunction

  initial begin
    int fd;
    string key;
    int value;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    fd = $fopen({outdir, "/schedule.txt"}, "r");
    if (fd == 0) $fatal(1, "schedule.txt missing");
    while ($fscanf(fd, "%s %d", key, value) == 2) schedule[key] = value;
    $fclose(fd);
    if (!schedule.exists("end")) $fatal(1, "schedule.txt incomplete");
    cycles = schedule["cycles"];
    // every attack waits for its gain to come back through the amplifier
    catch_limit = schedule["catch_cycles"] + 4 * int'(cfg.amp_latency);
    settle_limit = schedule["settle_cycles"] + 4 * int'(cfg.amp_latency);
    if (cycles > MAX_CYCLES) $fatal(1, "input too long");
    $readmemh({outdir, "/input.hex"}, input_words);
  end

  // AMPLIFIER, ADC AND CONTROL
  // Everything is driven at the falling edge, from the gain word on the port in that cycle.
  int cycle = 0;
  logic [GAIN_W-1:0] port_gain[MAX_CYCLES];
  real applied_factor[MAX_CYCLES];  // compensation the front owes each ADC cycle
  logic adc_clipped[MAX_CYCLES];
  real model_out[MAX_CYCLES][2][2];  // (ADC - DC estimate) x factor
  real dc_model[2];  // per rail, E(k)
  real dc_model_before[2];  // E(k-1)
  real dc_sum_delay[2][2];  // x0 + x1 of cycles k-1 and k-2
  int last_clip = -100000;

  function automatic logic in_window(int cycle, string first, string last);
    return cycle >= schedule[first] && cycle < schedule[last];
  endfunction

  function automatic logic active_schedule(int cycle);
    return in_window(cycle, "active_on", "active_off");
  endfunction

  function automatic real input_power(int cycle);
    real sum = 0.0;
    for (int sample = 0; sample < 2; sample ++) begin
      sum += input_part(cycle, sample, 0) ** 2 + input_part(cycle, sample, 1) ** 2;
    end
    return sum / 2.0;
  endfunction

  function automatic logic signed [ADC_W-1:0] adc_code(real value);
    real limited;
    limited = value;
    if (limited > 2047.0) limited = 2047.0;
    if (limited < -2048.0) limited = -2048.0;
    return ADC_W'($rtoi(limited + (limited >= 0 ? 0.5 : -0.5)));
  endfunction

  function automatic logic is_clip(logic signed [ADC_W-1:0] code);
    return code == 12'sd2047 || code == -12'sd2048;
  endfunction

  initial begin
    sys_rst_n = 1'b0;
    rst_n = 1'b0;
    dp_hold = 1'b1;
    select_front_active = 1'b0;
    adc_front_pair = '0;
    plan_front_tick = '0;
    cfg = '0;
    cfg.agc_enable = 1'b0;
    cfg.gain_manual = 10'd512;
    cfg.gain_min = 10'd128;
    cfg.gain_max = 10'd900;
    cfg.gain_ref = 10'd512;
    void'($value$plusargs("amp_latency=%d", amp_latency));
    cfg.amp_latency = 6'(amp_latency);
    cfg.dc_shift = 5'd9;
    cfg.window_log2 = 5'd6;
    cfg.attack_power = 16'd96;
    cfg.attack_clips = 8'd4;
    cfg.attack_step = 8'd96;
    cfg.decay_step = 4'd15;
    cfg.decay_interval = 16'd32;
    cfg.hold_cycles = 16'd512;
    cfg.target_power = 16'd320;
  end

  always @(negedge clk) begin
    if (cycle < cycles) begin
      real gain;
      real re;
      real im;
      logic [GAIN_W-1:0] applied;
      logic system_reset;
      jh_adc_pair_t pair;

      // reset and control schedule
      system_reset = in_window(cycle, "system_reset_on", "system_reset_off");
      sys_rst_n <= !(cycle < 4 || system_reset);
      rst_n <= !(cycle < 4 || system_reset || in_window(cycle, "reset_on", "reset_off"));
      dp_hold <= cycle < 4 || system_reset || in_window(cycle, "hold_on", "reset_off");
      if (cycle == schedule["limit_write"]) cfg.gain_max <= 10'd400;
      if (cycle == schedule["manual_step"]) cfg.gain_manual <= 10'd608;
      if (cycle == schedule["manual_step"] + 700) cfg.gain_manual <= 10'd560;
      if (cycle == schedule["manual_step"] + 800) cfg.gain_manual <= 10'd575;
      if (cycle == schedule["manual_step"] + 900) cfg.gain_manual <= 10'd608;
      if (cycle == schedule["agc_on"]) begin
        cfg.agc_enable  <= 1'b1;
        cfg.window_log2 <= 5'd5;
      end
      select_front_active <= active_schedule(cycle);

      // amplifier applies the word of amp_latency cycles ago
      port_gain[cycle] = front_amp_gain;
      applied = (cycle >= amp_latency) ? port_gain[cycle-amp_latency] : 10'd512;
      gain = 10.0 ** ((real'(applied) - 512.0) / 320.0);
      applied_factor[cycle] = 10.0 ** ((real'(cfg.gain_ref) - real'(applied)) / 320.0);
      adc_clipped[cycle] = 1'b0;
      for (int sample = 0; sample < 2; sample ++) begin
        re = input_part(cycle, sample, 0) * gain + real'(schedule["dc_re"]);
        im = input_part(cycle, sample, 1) * gain + real'(schedule["dc_im"]);
        if (sample == 0) begin
          pair.s0.re = adc_code(re);
          pair.s0.im = adc_code(im);
          adc_clipped[cycle] |= is_clip(pair.s0.re) || is_clip(pair.s0.im);
        end else begin
          pair.s1.re = adc_code(re);
          pair.s1.im = adc_code(im);
          adc_clipped[cycle] |= is_clip(pair.s1.re) || is_clip(pair.s1.im);
        end
      end
      if (adc_clipped[cycle]) last_clip = cycle;

      // DC removal model: one leaky integrator per rail, leak 2^-dc_shift per sample, updated in
      // every cycle, apertures or not. The input term lags the samples by two cycles and the leak
      // acts on the estimate of the cycle before. The shift is kept constant in this test, and
      // the bit-exact recursion with shift changes is checked in tb_front_limits.
      if (!rst_n) begin
        for (int rail = 0; rail < 2; rail++) begin
          dc_model[rail] = 0.0;
          dc_model_before[rail] = 0.0;
          dc_sum_delay[rail] = '{0.0, 0.0};
        end
      end
      model_out[cycle][0][0] = (real'(pair.s0.re) - dc_model[0]) * applied_factor[cycle];
      model_out[cycle][0][1] = (real'(pair.s0.im) - dc_model[1]) * applied_factor[cycle];
      model_out[cycle][1][0] = (real'(pair.s1.re) - dc_model[0]) * applied_factor[cycle];
      model_out[cycle][1][1] = (real'(pair.s1.im) - dc_model[1]) * applied_factor[cycle];
      for (int rail = 0; rail < 2; rail++) begin
        real estimate;
        estimate = dc_model[rail];
        dc_model[rail] += (dc_sum_delay[rail][1] - 2.0 * dc_model_before[rail])
            / real'(1 << cfg.dc_shift);
        dc_model_before[rail] = estimate;
        dc_sum_delay[rail][1] = dc_sum_delay[rail][0];
      end
      dc_sum_delay[0][0] = real'(pair.s0.re) + real'(pair.s1.re);
      dc_sum_delay[1][0] = real'(pair.s0.im) + real'(pair.s1.im);
      adc_front_pair  <= pair;
      plan_front_tick <= TICK_W'(2 * cycle);
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // OUTPUT AGAINST THE AMPLIFIER INPUT
  // The level after the front is the amplifier input times 10^((gain_ref - 512) / 320).
  real out_power[MAX_CYCLES];
  logic out_checked[MAX_CYCLES];
  logic out_seen[MAX_CYCLES];
  real out_sample[MAX_CYCLES][2][2];
  int checked = 0;
  int latency = -1;
  int valid_after_reset = -1;
  int valid_after_system_reset = -1;
  real worst = 0.0;
  real dc_sum_re = 0.0;
  real dc_sum_im = 0.0;
  int dc_count = 0;

  function automatic logic excluded(int source);
    return source < schedule["dc_settled"]
        || (source >= schedule["reset_on"] && source < schedule["reset_off"] + RESET_RECOVERY)
        || (source >= schedule["system_reset_on"]
            && source < schedule["system_reset_off"] + RESET_RECOVERY);
  endfunction

  function automatic int last_clip_before(int source);
    for (int c = source; c >= 0; c--) begin
      if (adc_clipped[c]) return c;
    end
    return -100000;
  endfunction

  initial begin
    for (int c = 0; c < MAX_CYCLES; c++) begin
      out_checked[c] = 1'b0;
      out_seen[c] = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (cycle > 4 && $isunknown({front_chan_valid, front_amp_gain, front_host_status})) begin
      fail($sformatf("cycle %0d: unknown control output", cycle));
    end
    if (rst_n && front_chan_valid && $isunknown(front_chan_pair)) begin
      fail($sformatf("cycle %0d: unknown output sample", cycle));
    end
  end

  always @(negedge clk) begin
    if (rst_n && front_chan_valid) begin
      int  source;
      real scale;
      real tolerance;
      real power;
      source = int'(front_chan_pair.tick) / 2;
      if (latency < 0) latency = cycle - source;
      if (front_chan_pair.tick[0] || cycle - source != latency) begin
        fail($sformatf("output tick %0d in cycle %0d", front_chan_pair.tick, cycle));
      end else begin
        scale = 10.0 ** ((real'(cfg.gain_ref) - 512.0) / 320.0);
        tolerance = 0.1 * applied_factor[source] + SAMPLE_TOLERANCE;
        power = 0.0;
        for (int sample = 0; sample < 2; sample ++) begin
          real want_re;
          real want_im;
          real got_re;
          real got_im;
          want_re = input_part(source, sample, 0) * scale;
          want_im = input_part(source, sample, 1) * scale;
          got_re = real'(sample == 0 ? front_chan_pair.s0.re : front_chan_pair.s1.re);
          got_im = real'(sample == 0 ? front_chan_pair.s0.im : front_chan_pair.s1.im);
          out_sample[source][sample][0] = got_re;
          out_sample[source][sample][1] = got_im;
          power += got_re * got_re + got_im * got_im;
          if (!excluded(source)) begin
            real error_re;
            real error_im;
            if (source < schedule["dc_settled"] + DC_SPAN) begin
              dc_sum_re += got_re - want_re;
              dc_sum_im += got_im - want_im;
              dc_count++;
            end
            error_re = got_re - model_out[source][sample][0];
            error_im = got_im - model_out[source][sample][1];
            if (error_re < 0) error_re = -error_re;
            if (error_im < 0) error_im = -error_im;
            if (error_re > worst) worst = error_re;
            if (error_im > worst) worst = error_im;
            if (error_re > tolerance || error_im > tolerance) begin
              fail($sformatf(
                   "cycle %0d sample %0d: got (%.0f, %.0f), model (%.2f, %.2f)",
                   source,
                   sample,
                   got_re,
                   got_im,
                   model_out[source][sample][0],
                   model_out[source][sample][1]
                   ));
            end
          end
        end
        out_power[source]   = power / 2.0;
        out_checked[source] = !excluded(source);
        out_seen[source]    = 1'b1;
        if (!excluded(source)) checked++;
      end
      if (cycle > schedule["reset_off"] && cycle < schedule["system_reset_on"]
          && valid_after_reset < 0) begin
        valid_after_reset = cycle;
      end
      if (cycle > schedule["system_reset_off"] && valid_after_system_reset < 0) begin
        valid_after_system_reset = cycle;
      end
    end
  end

  // GAIN WORD RULES
  int   last_attack = -100000;
  int   last_decay = -100000;
  int   attacks_in_step = 0;
  int   last_step_attack = -1;
  int   attacks_while_active = 0;
  int   decays = 0;

  // Signals driven at a falling edge are read here before they change, so they hold the values
  // the front saw at the rising edge that made the gain word of this cycle. The word must hold
  // from the first edge under the hold bit, a cycle before the datapath reset itself.
  logic hold_prev = 1'b1;
  int   running_gain = -1;  // word in the last cycle out of the hold
  int   held_gain = -1;  // word before the datapath reset alone
  int   system_reset_from = -1;  // word before the system reset
  int   hold_checks = 0;
  int   unity_checks = 0;

  always @(negedge clk) begin
    if (cycle > 0 && cycle < cycles && !dp_hold && !hold_prev) begin
      int previous;
      int now;
      previous = int'(port_gain[cycle-1]);
      now = int'(front_amp_gain);
      if (!cfg.agc_enable) begin
        if (now != int'(cfg.gain_manual)) begin
          fail($sformatf("cycle %0d: gain %0d with the gain control off", cycle, now));
        end
      end else if (now < previous) begin
        last_attack = cycle;
        if (now != previous - int'(cfg.attack_step) && now != int'(cfg.gain_min)) begin
          fail($sformatf("cycle %0d: attack from %0d to %0d", cycle, previous, now));
        end
        if (cycle >= schedule["step_up"] && cycle < schedule["step_down"]) begin
          attacks_in_step++;
          last_step_attack = cycle;
        end
        if (select_front_active) attacks_while_active++;
      end else if (now > previous) begin
        decays++;
        if (now != previous + int'(cfg.decay_step) && now != int'(cfg.gain_max)) begin
          fail($sformatf("cycle %0d: decay from %0d to %0d", cycle, previous, now));
        end
        if (cycle - last_attack < int'(cfg.hold_cycles)) begin
          fail($sformatf("cycle %0d: decay %0d cycles after an attack", cycle, cycle - last_attack
               ));
        end
        if (cycle - last_decay < int'(cfg.decay_interval)) begin
          fail($sformatf("cycle %0d: decay %0d cycles after the last", cycle, cycle - last_decay));
        end
        if (select_front_active) begin
          fail($sformatf("cycle %0d: decay inside an aperture", cycle));
        end
        last_decay = cycle;
      end
      if (now < int'(cfg.gain_min) || now > int'(cfg.gain_max)) begin
        fail($sformatf("cycle %0d: gain %0d outside the limits", cycle, now));
      end
    end
    if (!rst_n && cycle > 8) begin
      if (front_chan_valid) fail($sformatf("cycle %0d: valid during reset", cycle));
    end

    // the system reset sets unity, and the word holds through a datapath reset alone
    if (cycle > 0 && !sys_rst_n) begin
      unity_checks++;
      if (front_amp_gain != 10'(GAIN_UNITY)) begin
        fail($sformatf("cycle %0d: gain %0d in the system reset", cycle, front_amp_gain));
      end
    end else if (dp_hold && running_gain >= 0) begin
      hold_checks++;
      if (held_gain < 0) held_gain = running_gain;
      if (int'(front_amp_gain) != running_gain) begin
        fail($sformatf(
             "cycle %0d: gain %0d in the datapath reset, %0d before it",
             cycle,
             front_amp_gain,
             running_gain
             ));
      end
    end
    if (cycle == schedule["system_reset_on"]) system_reset_from = int'(front_amp_gain);
    if (!dp_hold) running_gain = int'(front_amp_gain);
    hold_prev <= dp_hold;
  end

  // CLIP COUNT
  // The clip count of FRONT_EVENTS saturates, so outside a reset it never
  // falls, and it can never pass the clipped rails seen at the ADC port.
  longint clip_rails = 0;
  int clip_count_last = 0;
  int clip_count_rises = 0;

  always @(posedge clk) begin
    automatic int count = int'(front_host_status.clip_count);
    if (dp_hold) begin
      if (cycle > 4 && count != 0) fail($sformatf("cycle %0d: clip count %0d in reset", cycle, count));
      if (cycle > 4 && front_host_status.window_power != 16'hFFFF)
        fail($sformatf("cycle %0d: window power 0x%04x in reset", cycle, front_host_status.window_power));
      if (cycle > 4 && front_host_status.attack_count != 0)
        fail($sformatf("cycle %0d: attack count %0d in reset", cycle, front_host_status.attack_count));
      clip_rails = 0;
    end else begin
      if (count < clip_count_last) begin
        fail($sformatf("cycle %0d: clip count fell from %0d to %0d", cycle, clip_count_last, count));
      end
      if (longint'(count) > clip_rails) begin
        fail($sformatf("cycle %0d: clip count %0d after %0d clipped rails", cycle, count, clip_rails));
      end
      if (count > clip_count_last) clip_count_rises++;
    end
    clip_rails += longint'(is_clip(adc_front_pair.s0.re)) + longint'(is_clip(adc_front_pair.s0.im))
        + longint'(is_clip(adc_front_pair.s1.re)) + longint'(is_clip(adc_front_pair.s1.im));
    clip_count_last = count;
  end

  // TIMED CHECKS
  always @(negedge clk) begin
    if (cycle == schedule["power_check"]) begin
      int want;
      want = (schedule["power_expected"] + 8) / 16;
      $display("window power %0d, model %0d (1/16 dB below full scale)",
               front_host_status.window_power, want);
      if (int'(front_host_status.window_power) > want + POWER_TOLERANCE
          || int'(front_host_status.window_power) < want - POWER_TOLERANCE) begin
        fail("window power against the model");
      end
      if (dc_count == 0) fail("no samples for the DC check");
      else begin
        $display("DC residual (%.3f, %.3f) over %0d samples", dc_sum_re / dc_count,
                 dc_sum_im / dc_count, dc_count);
        if (dc_sum_re / dc_count > DC_TOLERANCE || dc_sum_re / dc_count < -DC_TOLERANCE
            || dc_sum_im / dc_count > DC_TOLERANCE || dc_sum_im / dc_count < -DC_TOLERANCE) begin
          fail("DC not removed");
        end
      end
    end
    if (cycle == schedule["decay_check"]) begin
      int power;
      power = int'(front_host_status.window_power);
      $display("after decay: gain %0d, window power %0d, target %0d", front_amp_gain, power,
               cfg.target_power);
      if (power > int'(cfg.target_power) || power < int'(cfg.target_power) - int'(cfg.decay_step) - 4) begin
        fail("decay did not stop at the target");
      end
    end
  end

  // TONE AFTER A RESET
  // The sample check leaves out the DC transient after a reset. Correlating the output with the
  // amplifier input over one tone period of eight samples cancels the DC residual, so the
  // compensation is checked from the first valid output on.
  task automatic check_tone(input string name, input int first, input int last,
                            output int first_window);
    int  windows = 0;
    real worst_tone = 0.0;
    first_window = -1;
    for (int c = first; c + 3 < last && c + 3 < cycles; c++) begin
      logic usable;
      real  cross_re;
      real  cross_im;
      real  energy;
      real  error;
      usable = 1'b1;
      for (int k = 0; k < 4; k++) begin
        usable &= out_seen[c+k] && !adc_clipped[c+k] && applied_factor[c+k] == applied_factor[c];
      end
      if (usable) begin
        cross_re = 0.0;
        cross_im = 0.0;
        energy   = 0.0;
        for (int k = 0; k < 4; k++) begin
          for (int sample = 0; sample < 2; sample ++) begin
            real want_re;
            real want_im;
            real got_re;
            real got_im;
            want_re = input_part(c + k, sample, 0) *
                10.0 ** ((real'(cfg.gain_ref) - 512.0) / 320.0);
            want_im = input_part(c + k, sample, 1) *
                10.0 ** ((real'(cfg.gain_ref) - 512.0) / 320.0);
            got_re = out_sample[c+k][sample][0];
            got_im = out_sample[c+k][sample][1];
            cross_re += got_re * want_re + got_im * want_im;
            cross_im += got_im * want_re - got_re * want_im;
            energy += want_re * want_re + want_im * want_im;
          end
        end
        error = ((cross_re / energy - 1.0) ** 2 + (cross_im / energy) ** 2) ** 0.5;
        if (error > worst_tone) worst_tone = error;
        if (first_window < 0) first_window = c;
        windows++;
        if (error > TONE_TOLERANCE) begin
          fail($sformatf("%s: tone off by %.4f in the period from cycle %0d", name, error, c));
        end
      end
    end
    $display("%s: tone compared over %0d periods from cycle %0d, worst error %.4f", name, windows,
             first_window - first, worst_tone);
    if (windows < TONE_MIN_WINDOWS) fail($sformatf("%s: too few tone periods compared", name));
  endtask

  // FINAL CHECKS
  task automatic final_checks();
    int steps = 0;
    int first_tone;
    int clip_end;
    clip_end = last_clip_before(schedule["step_down"]);
    $display(
        "30 dB step: %0d attacks, last clipped ADC sample %0d cycles after the step, last attack after %0d",
        attacks_in_step, clip_end - schedule["step_up"], last_step_attack - schedule["step_up"]);
    if (attacks_in_step == 0) fail("no attack on the 30 dB step");
    if (clip_end - schedule["step_up"] > catch_limit) fail("30 dB step not caught in time");
    if (last_step_attack - schedule["step_up"] > settle_limit) fail("attacks went on too long");
    if (attacks_while_active == 0) fail("no attack inside the aperture");
    if (decays == 0) fail("no decay");
    if (valid_after_reset < 0 || valid_after_reset > schedule["reset_off"] + 100) begin
      fail($sformatf("output after the reset resumed in cycle %0d", valid_after_reset));
    end
    if (valid_after_system_reset < 0
        || valid_after_system_reset > schedule["system_reset_off"] + 100) begin
      fail($sformatf("output resumed in cycle %0d after the system reset", valid_after_system_reset
           ));
    end

    // hold through the datapath reset, unity after the system reset
    $display(
        "datapath reset: word %0d held %0d cycles, system reset: word %0d, unity in %0d cycles",
        held_gain, hold_checks, system_reset_from, unity_checks);
    if (hold_checks == 0 || held_gain == GAIN_UNITY || held_gain < 0) begin
      fail("the datapath reset came with the word at unity, so the hold is not seen");
    end
    if (system_reset_from == GAIN_UNITY) fail("the system reset came with the word at unity");
    if (held_gain <= int'(cfg.gain_max)) begin
      fail("the limit written in the reset is not below the held word");
    end

    // compensation from the first valid output after each reset
    check_tone("datapath reset", schedule["reset_off"], schedule["reset_off"] + RESET_RECOVERY,
               first_tone);
    if (first_tone != valid_after_reset - latency) begin
      fail("tone not compared from the first output after the datapath reset");
    end
    check_tone("system reset", schedule["system_reset_off"],
               schedule["system_reset_off"] + RESET_RECOVERY, first_tone);
    if (first_tone != valid_after_system_reset - latency) begin
      fail("tone not compared from the first output after the system reset");
    end

    // level before and after every applied gain change
    for (int c = level_span; c < cycles - level_span - amp_latency; c++) begin
      if (port_gain[c] != port_gain[c-1]) begin
        int   applied;
        logic usable;
        real  previous;
        real  after;
        real  input_previous;
        real  input_after;
        real  ratio;
        applied = c + amp_latency;
        usable = 1'b1;
        previous = 0.0;
        after = 0.0;
        input_previous = 0.0;
        input_after = 0.0;
        // the DC estimate needs a few time constants after an input level change
        for (int k = applied - level_span - LEVEL_QUIET; k < applied + level_span; k++) begin
          real ratio_step;
          ratio_step = input_power(k) / input_power(k - 1);
          usable &= (k > 0) && ratio_step < 1.01 && ratio_step > 0.99;
        end
        for (int k = 0; k < level_span; k++) begin
          usable &= out_checked[applied-1-k] && out_checked[applied+k];
          usable &= !adc_clipped[applied-1-k] && !adc_clipped[applied+k];
          previous += out_power[applied-1-k];
          after += out_power[applied+k];
          input_previous += input_power(applied - 1 - k);
          input_after += input_power(applied + k);
        end
        if (usable) begin
          steps++;
          ratio = 10.0 * $log10((after / previous) / (input_after / input_previous));
          if (ratio > LEVEL_TOLERANCE_DB || ratio < -LEVEL_TOLERANCE_DB) begin
            fail($sformatf("level changes by %.3f dB at the gain step of cycle %0d", ratio, c));
          end
        end
      end
    end
    $display("compared %0d output pairs, worst error %.3f LSB, latency %0d cycles", checked, worst,
             latency);
    $display("output valid again %0d cycles after the reset",
             valid_after_reset - schedule["reset_off"]);
    $display("level compared across %0d gain steps, %0d decays", steps, decays);
    if (steps < 6) fail("too few gain steps for the level check");
    if (checked < 4000) fail("too few output pairs checked");
    if (clip_count_rises == 0) fail("the clip count never rose");
  endtask

  initial begin
    wait (cycles > 0);
    wait (cycle == cycles);
    final_checks();
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(3.0 * MAX_CYCLES * 1.2);
    $fatal(1, "watchdog expired");
  end

endmodule
