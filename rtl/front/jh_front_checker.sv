// Assertions on the front: gain word rules, the DC estimate and the output stream.
module jh_front_checker
  import jh_pkg::*;
#(
    parameter int DC_W = 38
) (
    input logic                 clk,
    input logic                 sys_rst_n,
    input logic                 rst_n,
    input logic                 dp_hold,
    input logic                 select_front_active,
    input logic                 agc_enable,
    input logic [   GAIN_W-1:0] gain_min,
    input logic [   GAIN_W-1:0] gain_max,
    input logic [   GAIN_W-1:0] gain_manual,
    input logic [          7:0] attack_step,
    input logic                 front_chan_valid,
    input logic [   TICK_W-1:0] front_chan_tick,
    input logic [   GAIN_W-1:0] front_amp_gain,
    input logic                 dc_enable,
    input logic [ 1:0][DC_W-1:0] dc_estimate  // im, re
);

  localparam logic [TICK_W-1:0] TICK_STEP = TICK_W'(TICKS_PER_CYCLE);
  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'(GAIN_UNITY);

  logic in_limits;

  assign in_limits = (front_amp_gain >= gain_min) && (front_amp_gain <= gain_max);

  // RESETS
  // Only the datapath reset restarts the start count that covers the unknown gain history after
  // power-up, so the system reset must always come with it.
  a_reset_order :
  assert property (@(posedge clk) !sys_rst_n |-> !rst_n);

  a_gain_reset :
  assert property (@(posedge clk) !sys_rst_n |=> front_amp_gain == GAIN_RESET);

  a_gain_held :
  assert property (@(posedge clk) disable iff (!sys_rst_n) dp_hold |=> $stable(front_amp_gain));

  // GAIN WORD
  // Rules that look back a cycle skip the cycle after one under the hold bit, because the word
  // then still holds its value from before the reset, whatever the settings are now.
  property p_gain_limits;
    @(posedge clk) disable iff (!rst_n) !$past(
        dp_hold
    ) && $past(
        agc_enable
    ) && $past(
        in_limits
    ) && $stable(
        gain_min
    ) && $stable(
        gain_max
    ) |-> in_limits;
  endproperty
  a_gain_limits :
  assert property (p_gain_limits);

  property p_hold;
    @(posedge clk) disable iff (!rst_n) !$past(
        dp_hold
    ) && $past(
        agc_enable
    ) && $past(
        select_front_active
    ) && $past(
        in_limits
    ) |-> front_amp_gain <= $past(
        front_amp_gain
    );
  endproperty
  a_hold :
  assert property (p_hold);

  property p_attack_step;
    @(posedge clk) disable iff (!rst_n) !$past(
        dp_hold
    ) && $past(
        agc_enable
    ) && $past(
        in_limits
    ) && front_amp_gain < $past(
        front_amp_gain
    ) |-> front_amp_gain == gain_min || front_amp_gain == $past(
        front_amp_gain
    ) - GAIN_W'($past(
        attack_step
    ));
  endproperty
  a_attack_step :
  assert property (p_attack_step);

  property p_manual;
    @(posedge clk) disable iff (!rst_n) !$past(
        dp_hold
    ) && !$past(
        agc_enable
    ) |-> front_amp_gain == $past(
        gain_manual
    );
  endproperty
  a_manual :
  assert property (p_manual);

  // DC ESTIMATE
  // At a shift of 2 the lagged leak lets the estimate overshoot to 5/3 of the ADC range, so
  // only its top two bits must agree. From a shift of 3 on it stays inside the ADC range.
  function automatic logic in_range(logic [1:0] top);
    return (top == 2'b00) || (top == 2'b11);
  endfunction

  a_dc_range :
  assert property (@(posedge clk) disable iff (!rst_n) dc_enable |->
      in_range(dc_estimate[0][DC_W-1-:2]) && in_range(dc_estimate[1][DC_W-1-:2]));

  // OUTPUT STREAM
  a_valid_stays :
  assert property (@(posedge clk) disable iff (!rst_n) front_chan_valid |=> front_chan_valid);

  property p_tick_steps;
    @(posedge clk) disable iff (!rst_n) front_chan_valid && $past(
        front_chan_valid
    ) |-> front_chan_tick == $past(
        front_chan_tick
    ) + TICK_STEP;
  endproperty
  a_tick_steps :
  assert property (p_tick_steps);

endmodule

bind jh_front jh_front_checker #(
    .DC_W(DC_W)
) u_jh_front_checker (
    .clk                (clk),
    .sys_rst_n          (sys_rst_n),
    .rst_n              (rst_n),
    .dp_hold            (dp_hold),
    .select_front_active(select_front_active),
    .agc_enable         (host_front_cfg.agc_enable),
    .gain_min           (host_front_cfg.gain_min),
    .gain_max           (host_front_cfg.gain_max),
    .gain_manual        (host_front_cfg.gain_manual),
    .attack_step        (host_front_cfg.attack_step),
    .front_chan_valid   (front_chan_valid),
    .front_chan_tick    (front_chan_pair.tick),
    .front_amp_gain     (front_amp_gain),
    .dc_enable          (dc_enable),
    .dc_estimate        ({dc_im_q, dc_re_q})
);
