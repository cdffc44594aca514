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

  initial begin
    select_front_active = 1'b0;
    plan_front_tick = '0;
    check_attack_floor();
    check_clip_saturation();
    check_decay_ceiling();
    check_long_window();
    repeat (SETTLE_CYCLES) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
