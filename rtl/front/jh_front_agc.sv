// Wideband power, clip count and the gain word: attack, decay and hold.
module jh_front_agc
  import jh_pkg::*;
  import jh_front_tables_pkg::*;
#(
    parameter int SAMPLE_W = 18,
    parameter int SAMPLE_FRAC = 4
) (
    input logic clk,
    input logic sys_rst_n,
    input logic rst_n,
    input logic dp_hold,

    // The DC and compensation fields of the configuration are used elsewhere in the front.
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_cfg_front_t host_front_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          select_front_active,

    input logic                          dc_valid,
    input logic [1:0][1:0][SAMPLE_W-1:0] dc_pair,
    input logic [1:0]                    dc_clips,

    output logic             [GAIN_W-1:0] agc_gain,
    output jh_front_status_t              front_host_status
);

  localparam int INT_W = SAMPLE_W - SAMPLE_FRAC + 1;
  localparam int SQUARE_W = 2 * INT_W;
  localparam int PAIR_ENERGY_W = SQUARE_W + 2;
  localparam int WINDOW_MAX_LOG2 = 24;
  localparam int SUM_W = PAIR_ENERGY_W + WINDOW_MAX_LOG2;
  localparam int TOP_W = $clog2(SUM_W);
  localparam int COUNT_W = WINDOW_MAX_LOG2;
  localparam int SETTLE_W = 7;
  localparam int SETTLE_EXTRA = 6;  // amplifier port to measurement stage, beyond amp_latency
  localparam int FULL_SCALE_LOG2 = 2 * (ADC_W - 1) + 1;  // log2 of 2 x 2048^2 per pair
  localparam int GAIN_CALC_W = GAIN_W + 2;
  localparam logic [15:0] POWER_NONE = 16'hFFFF;
  localparam logic [4:0] WINDOW_LOG2_MAX = 5'(WINDOW_MAX_LOG2);
  localparam logic [SETTLE_W-1:0] SETTLE_MARGIN = SETTLE_W'(SETTLE_EXTRA);
  localparam logic [TOP_W-1:0] TOP_BIT = TOP_W'(SUM_W - 1);
  localparam logic [7:0] FULL_SCALE_OCTAVES = 8'(FULL_SCALE_LOG2);
  localparam logic signed [23:0] LOG_HALF = 24'sd1 <<< (LOG_FRAC - 1);

  // SQUARES
  logic measure_valid_q;
  logic square_valid_q;
  logic [SQUARE_W-1:0] square_q[2][2];
  logic [1:0] square_clips_q;
  logic [PAIR_ENERGY_W-1:0] energy_q;
  logic [1:0] measure_clips_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q  <= 1'b0;
      measure_valid_q <= 1'b0;
    end else begin
      square_valid_q  <= dc_valid;
      measure_valid_q <= square_valid_q;
    end
  end

  logic signed [INT_W-1:0] whole[2][2];

  always_comb begin
    for (int sample = 0; sample < 2; sample ++) begin
      for (int part = 0; part < 2; part++) begin
        whole[sample][part] = INT_W
            '(($signed(dc_pair[sample][part]) + SAMPLE_W'(1 << (SAMPLE_FRAC - 1))) >>> SAMPLE_FRAC);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int sample = 0; sample < 2; sample ++) begin
      for (int part = 0; part < 2; part++) begin
        square_q[sample][part] <=
            $unsigned(SQUARE_W'(whole[sample][part]) * SQUARE_W'(whole[sample][part]));
      end
    end
    square_clips_q <= dc_clips;
    energy_q <= PAIR_ENERGY_W'(square_q[0][0]) + PAIR_ENERGY_W'(square_q[0][1])
        + PAIR_ENERGY_W'(square_q[1][0]) + PAIR_ENERGY_W'(square_q[1][1]);
    measure_clips_q <= square_clips_q;
  end

  // WINDOW
  // A window restarts after every gain change once the new gain reaches the measurement, so no
  // window mixes two gains and no attack fires on samples taken before the last one.
  logic [SETTLE_W-1:0] settle_q;
  logic settling;
  logic gain_event;
  logic [4:0] window_log2;
  logic [COUNT_W-1:0] window_count_q;
  logic [COUNT_W-1:0] window_last;
  logic [SUM_W-1:0] window_sum_q;
  logic [15:0] window_clips_q;
  logic [16:0] window_clips_next;
  logic window_end;

  assign settling = (settle_q != '0);
  assign window_log2 = (host_front_cfg.window_log2 > WINDOW_LOG2_MAX) ? WINDOW_LOG2_MAX
      : host_front_cfg.window_log2;
  assign window_last = COUNT_W'(({(COUNT_W + 1) {1'b1}} << window_log2) ^ {(COUNT_W + 1) {1'b1}});
  assign window_end = measure_valid_q && !settling && !gain_event && (window_count_q == window_last);
  assign window_clips_next = {1'b0, window_clips_q} + 17'(measure_clips_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '1;
    end else if (gain_event) begin
      settle_q <= SETTLE_W'(host_front_cfg.amp_latency) + SETTLE_MARGIN;
    end else if (settling) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      window_sum_q   <= '0;
      window_clips_q <= '0;
    end else if (settling || gain_event || window_end) begin
      window_count_q <= '0;
      window_sum_q   <= '0;
      window_clips_q <= '0;
    end else if (measure_valid_q) begin
      window_count_q <= window_count_q + 1'b1;
      window_sum_q   <= window_sum_q + SUM_W'(energy_q);
      window_clips_q <= window_clips_next[16] ? 16'hFFFF : window_clips_next[15:0];
    end
  end

  // POWER LOGARITHM
  // power = 160 log10(2^(23 + n) / sum), n the window length as log2 cycles. The pipeline result
  // is dropped when the gain changes before it is out.
  logic [4:0] log_valid_q;
  logic [SUM_W-1:0] log_sum_q;
  logic [4:0] log_window_q[2];
  logic [TOP_W-1:0] log_top_q;
  logic log_zero_q[3];
  logic [SUM_W-1:0] log_held_q;
  logic signed [7:0] log_octaves_q;
  logic [LOG_BITS-1:0] log_mant_q;
  logic signed [23:0] log_whole_q;
  logic [13:0] log_frac_q;
  logic [15:0] log_power_q;
  logic [15:0] power_q;
  logic power_fresh_q;
  logic [TOP_W-1:0] leading_one;
  logic signed [23:0] log_value;

  function automatic logic [LOG_BITS-1:0] mantissa(logic [SUM_W-1:0] sum, logic [TOP_W-1:0] top);
    return LOG_BITS'((sum << (TOP_BIT - top)) >> (SUM_W - 1 - LOG_BITS));
  endfunction

  always_comb begin
    leading_one = '0;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (log_sum_q[bit_index]) leading_one = $unsigned(TOP_W'(bit_index));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= '0;
    end else if (gain_event) begin
      log_valid_q <= '0;
    end else begin
      log_valid_q <= {log_valid_q[3:0], window_end};
    end
  end

  always_ff @(posedge clk) begin
    log_sum_q <= window_sum_q + SUM_W'(energy_q);
    log_window_q[0] <= window_log2;
    log_top_q <= leading_one;
    log_zero_q[0] <= (log_sum_q == '0);
    log_window_q[1] <= log_window_q[0];
    log_held_q <= log_sum_q;
    log_zero_q[1] <= log_zero_q[0];
    log_octaves_q <= $signed(FULL_SCALE_OCTAVES + 8'(log_window_q[1]) - 8'(log_top_q));
    log_mant_q <= mantissa(log_held_q, log_top_q);
    log_zero_q[2] <= log_zero_q[1];
    log_whole_q <= 24'(log_octaves_q) * 24'(DB_PER_OCTAVE);
    log_frac_q <= LOG_MANT[log_mant_q];
  end

  assign log_value = (log_whole_q - $signed({10'b0, log_frac_q}) + LOG_HALF) >>> LOG_FRAC;

  // Above full scale the power reads zero, and an empty window reads all ones.
  always_ff @(posedge clk) begin
    if (log_zero_q[2]) begin
      log_power_q <= POWER_NONE;
    end else if (log_value < 0) begin
      log_power_q <= '0;
    end else if (log_value > $signed({8'b0, POWER_NONE})) begin
      log_power_q <= POWER_NONE;
    end else begin
      log_power_q <= $unsigned(16'(log_value));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q <= POWER_NONE;
      power_fresh_q <= 1'b0;
    end else if (gain_event) begin
      power_fresh_q <= 1'b0;
    end else if (log_valid_q[4]) begin
      power_fresh_q <= 1'b1;
      power_q <= log_power_q;
    end
  end

  // ATTACK, DECAY AND HOLD
  logic attack_clip;
  logic attack_power;
  logic attack;
  logic decay;
  logic decay_due;
  logic [15:0] decay_count_q;
  logic [15:0] hold_count_q;
  logic hold_done;
  logic [GAIN_W-1:0] gain_q;
  logic signed [GAIN_CALC_W-1:0] gain_down;
  logic signed [GAIN_CALC_W-1:0] gain_up;
  logic [GAIN_W-1:0] gain_next;
  logic [GAIN_W-1:0] gain_limited;
  logic [GAIN_W-1:0] gain_steady;

  assign attack_clip = measure_valid_q && !settling && (host_front_cfg.attack_clips != '0)
      && (window_clips_next >= 17'(host_front_cfg.attack_clips));
  assign attack_power = log_valid_q[4] && (log_power_q < host_front_cfg.attack_power);
  assign attack = host_front_cfg.agc_enable && (attack_clip || attack_power);

  assign decay_due = (decay_count_q + 1'b1 >= host_front_cfg.decay_interval);
  assign hold_done = (hold_count_q >= host_front_cfg.hold_cycles);
  assign decay = host_front_cfg.agc_enable && decay_due && !select_front_active && hold_done
      && power_fresh_q && (power_q > host_front_cfg.target_power) && !settling;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decay_count_q <= '0;
      hold_count_q  <= '0;
    end else begin
      decay_count_q <= decay_due ? '0 : decay_count_q + 1'b1;
      if (attack) begin
        hold_count_q <= '0;
      end else if (hold_count_q != 16'hFFFF) begin
        hold_count_q <= hold_count_q + 1'b1;
      end
    end
  end

  assign gain_down = $signed(
      GAIN_CALC_W'(gain_q)
  ) - $signed(
      GAIN_CALC_W'(host_front_cfg.attack_step)
  );
  assign gain_up = $signed(GAIN_CALC_W'(gain_q)) + $signed(GAIN_CALC_W'(host_front_cfg.decay_step));

  always_comb begin
    gain_limited = gain_q;
    if (gain_q > host_front_cfg.gain_max) gain_limited = host_front_cfg.gain_max;
    if (gain_q < host_front_cfg.gain_min) gain_limited = host_front_cfg.gain_min;
    if (!host_front_cfg.agc_enable) begin
      gain_next = host_front_cfg.gain_manual;
    end else if (attack) begin
      gain_next = (gain_down < $signed(GAIN_CALC_W'(host_front_cfg.gain_min))) ?
          host_front_cfg.gain_min : $unsigned(GAIN_W'(gain_down));
    end else if (decay) begin
      gain_next = (gain_up > $signed(GAIN_CALC_W'(host_front_cfg.gain_max))) ?
          host_front_cfg.gain_max : $unsigned(GAIN_W'(gain_up));
    end else begin
      gain_next = gain_limited;
    end
  end

  // The event is formed beside the gain mux rather than after it, to keep the attack path short.
  assign gain_steady = host_front_cfg.agc_enable ? gain_limited : host_front_cfg.gain_manual;
  assign gain_event  = attack || decay || (gain_steady != gain_q);

  // The amplifier goes on applying the word through a datapath reset, so only the system reset
  // clears it. It holds from the cycle the datapath reset is requested, because gain_next is
  // formed from flops on the datapath reset.
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      gain_q <= GAIN_W'(GAIN_UNITY);
    end else if (!dp_hold) begin
      gain_q <= gain_next;
    end
  end

  assign agc_gain = gain_q;

  // STATUS
  logic [15:0] clip_total_q;
  logic [15:0] attack_total_q;
  logic [16:0] clip_total_next;

  assign clip_total_next = {1'b0, clip_total_q} + 17'(measure_clips_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_total_q   <= '0;
      attack_total_q <= '0;
    end else begin
      if (measure_valid_q) begin
        clip_total_q <= clip_total_next[16] ? 16'hFFFF : clip_total_next[15:0];
      end
      if (attack && (attack_total_q != 16'hFFFF)) begin
        attack_total_q <= attack_total_q + 1'b1;
      end
    end
  end

  // The host reads these on the system reset, so they show their reset values under the hold.
  assign front_host_status.gain = gain_q;
  assign front_host_status.window_power = dp_hold ? POWER_NONE : power_q;
  assign front_host_status.clip_count = dp_hold ? '0 : clip_total_q;
  assign front_host_status.attack_count = dp_hold ? '0 : attack_total_q;

endmodule
