// Root-raised-cosine shaping of the test burst to bin samples, with level and carrier offset.
module jh_tbg_shaper
  import jh_pkg::*;
  import jh_tbg_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tbg_shaper_start,
    input logic tbg_shaper_stop,
    // The burst record also carries the symbol source's fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_tbg_burst_t tbg_shaper_burst,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                        symbols_shaper_valid,
    input  logic                        symbols_shaper_preamble,
    input  logic [MAX_BITS_PER_SYM-1:0] symbols_shaper_bits,
    output logic                        shaper_symbols_advance,

    output logic                           shaper_tbg_valid,
    output logic         [BIN_FRAME_W-1:0] shaper_tbg_frame,
    output logic                           shaper_tbg_last,
    output jh_bin_cplx_t                   shaper_tbg_data,
    input  logic                           tbg_shaper_pop
);

  localparam int ACC_W = 11;  // sixths of a tick inside one symbol, below 250 D
  localparam int INDEX_W = LEN_W + 1;
  localparam int PHASE_IDX_W = 7;
  localparam int TRIG_IDX_W = 10;
  // A pulse row sums to at most 4,095 in magnitude and a rail to at most 343, so the rail sum
  // stays within 22 bits, the level product within 38 and the scaled sample within 19.
  localparam int SUM_W = 14;
  localparam int WEIGHT_W = 9;
  localparam int RAIL_SUM_W = 22;
  localparam int LEVEL_HALF_W = 8;
  localparam int LEVEL_PART_W = RAIL_SUM_W + LEVEL_HALF_W;
  localparam int LEVEL_PROD_W = 38;
  localparam int SCALED_W = 19;
  localparam int SCALED_LOW_W = 9;
  localparam int SCALED_PART_W = SCALED_W - SCALED_LOW_W;  // high part, and low part with a sign bit
  localparam int CARRIER_PART_W = SCALED_PART_W + TBG_TRIG_W;
  localparam int ROT_SUM_W = SCALED_W + TBG_TRIG_W + 1;
  localparam int OUT_MAX = (1 << (BIN_W - 1)) - 1;
  localparam int FIFO_DEPTH = 2;
  localparam logic [ACC_W-1:0] FRAME_STEP = ACC_W'(96);  // 16 ticks in sixths
  localparam int RECIPROCAL_250 = 16778;  // 2^22 / 250 rounded up, exact below 21,399

  // RAIL WEIGHTS
  // Rails are X = (1 - 2 sign) W with W one of 256 (preamble and QPSK), the inner or the outer
  // weight of the burst's modulation (8PSK 139 and 334, 16QAM 114 and 343), or 0 outside.
  typedef enum logic [1:0] {
    WEIGHT_NONE,
    WEIGHT_FULL,
    WEIGHT_INNER,
    WEIGHT_OUTER
  } weight_e;

  typedef struct packed {
    logic negative;
    weight_e weight;
  } rail_t;

  typedef struct packed {
    rail_t re;
    rail_t im;
  } window_entry_t;

  localparam logic [WEIGHT_W-1:0] WEIGHT_8PSK_INNER = WEIGHT_W'(139);
  localparam logic [WEIGHT_W-1:0] WEIGHT_8PSK_OUTER = WEIGHT_W'(334);
  localparam logic [WEIGHT_W-1:0] WEIGHT_16QAM_INNER = WEIGHT_W'(114);
  localparam logic [WEIGHT_W-1:0] WEIGHT_16QAM_OUTER = WEIGHT_W'(343);
  localparam logic [WEIGHT_W-1:0] WEIGHT_QPSK = WEIGHT_W'(256);

  // b0 and b1 give the signs. 8PSK takes its outer weight in-phase when b2 is zero and in
  // quadrature when it is one, 16QAM in-phase where b2 is one and in quadrature where b3 is.
  function automatic window_entry_t window_entry(input logic valid, input logic preamble,
                                                 input logic [MAX_BITS_PER_SYM-1:0] bits,
                                                 input jh_mod_e modulation);
    window_entry_t entry;
    entry.re.negative = bits[0];
    entry.im.negative = bits[1];
    entry.re.weight   = WEIGHT_NONE;
    entry.im.weight   = WEIGHT_NONE;
    if (valid) begin
      if (preamble || modulation == MOD_QPSK) begin
        entry.re.weight = WEIGHT_FULL;
        entry.im.weight = WEIGHT_FULL;
      end else if (modulation == MOD_8PSK) begin
        entry.re.weight = bits[2] ? WEIGHT_INNER : WEIGHT_OUTER;
        entry.im.weight = bits[2] ? WEIGHT_OUTER : WEIGHT_INNER;
      end else if (modulation == MOD_16QAM) begin
        entry.re.weight = bits[2] ? WEIGHT_OUTER : WEIGHT_INNER;
        entry.im.weight = bits[3] ? WEIGHT_OUTER : WEIGHT_INNER;
      end
    end
    return entry;
  endfunction

  window_entry_t symbol_entry;

  assign symbol_entry = window_entry(
      symbols_shaper_valid,
      symbols_shaper_preamble,
      symbols_shaper_bits,
      tbg_shaper_burst.modulation
  );

  typedef enum logic [2:0] {
    IDLE,
    LOAD,
    SETUP,
    ISSUE,
    DRAIN
  } state_e;

  // BURST CONSTANTS
  logic [1:0] rate_log_q;  // log2 D
  logic [ACC_W-1:0] symbol_sixths_q;  // 250 D
  // The weights and the level are kept once for each rail, because each bit drives a
  // whole product of its rail.
  localparam int RAILS = 2;  // in-phase, quadrature
  (* keep *) logic [RAILS-1:0][WEIGHT_W-1:0] weight_inner_q;
  (* keep *) logic [RAILS-1:0][WEIGHT_W-1:0] weight_outer_q;
  (* keep *) logic [RAILS-1:0][TBG_LEVEL_W-1:0] level_q;
  logic [ACC_W-1:0] reach_lead_q;  // 250 D - 241
  logic [TICK_W-1:0] first_tick_reach;


  // ISSUE STATE
  state_e state_q;
  logic [TICK_W-1:0] start_q;
  logic [TICK_W-1:0] reach_q;  // S + 241 - 250 D
  logic [ACC_W-1:0] acc_q;
  logic [INDEX_W-1:0] newest_q;  // symbol index of window entry 0
  window_entry_t [TBG_TAPS-1:0] window_q;
  logic [BIN_FRAME_W-1:0] frame_q;
  logic [OFFSET_W-1:0] carrier_q;
  logic [1:0] occupancy_q;  // samples in the pipe and the FIFO

  logic issue;
  logic issue_last;
  logic [ACC_W:0] acc_step;
  logic symbol_step;
  logic [INDEX_W-1:0] newest_end;

  logic [3:0] reach_remainder;  // ticks from the reach up to the first frame's tick

  // The lead is formed at START, which leaves a single 48-bit subtraction here.
  assign first_tick_reach = start_q - TICK_W'(reach_lead_q);
  assign reach_remainder = 4'd0 - reach_q[3:0];
  assign acc_step = {1'b0, acc_q} + {1'b0, FRAME_STEP};
  assign symbol_step = acc_step >= {1'b0, symbol_sixths_q};
  assign newest_end = INDEX_W'(tbg_shaper_burst.length) + INDEX_W'(unsigned'(10));
  assign issue = (state_q == ISSUE) && (occupancy_q < 2'(unsigned'(FIFO_DEPTH))) && !tbg_shaper_stop;
  assign issue_last = symbol_step && (newest_q == newest_end);
  assign shaper_symbols_advance = (state_q == SETUP) || (issue && symbol_step);

  logic fifo_push;
  logic fifo_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= IDLE;
      start_q         <= '0;
      rate_log_q      <= '0;
      symbol_sixths_q <= '0;
      reach_lead_q    <= '0;
      weight_inner_q  <= '0;
      weight_outer_q  <= '0;
      level_q         <= '0;
      reach_q         <= '0;
      acc_q           <= '0;
      newest_q        <= '0;
      window_q        <= '0;
      frame_q         <= '0;
      carrier_q       <= '0;
    end else if (tbg_shaper_stop) begin
      state_q <= IDLE;
    end else begin
      case (state_q)
        IDLE: begin
          if (tbg_shaper_start) begin
            state_q <= LOAD;
            start_q <= tbg_shaper_burst.start_tick;
            rate_log_q <= 2'd3 - 2'(tbg_shaper_burst.rate);
            symbol_sixths_q <= ACC_W'(unsigned'(250)) << (2'd3 - 2'(tbg_shaper_burst.rate));
            reach_lead_q <= (ACC_W'(unsigned'(250)) << (2'd3 - 2'(tbg_shaper_burst.rate)))
                - ACC_W'(unsigned'(241));
            level_q <= '{default: tbg_shaper_burst.level};
            if (tbg_shaper_burst.modulation == MOD_8PSK) begin
              weight_inner_q <= '{default: WEIGHT_8PSK_INNER};
              weight_outer_q <= '{default: WEIGHT_8PSK_OUTER};
            end else if (tbg_shaper_burst.modulation == MOD_16QAM) begin
              weight_inner_q <= '{default: WEIGHT_16QAM_INNER};
              weight_outer_q <= '{default: WEIGHT_16QAM_OUTER};
            end else begin
              weight_inner_q <= '{default: WEIGHT_QPSK};
              weight_outer_q <= '{default: WEIGHT_QPSK};
            end
          end
        end
        LOAD: begin
          state_q <= SETUP;
          reach_q <= first_tick_reach;
        end
        SETUP: begin
          // First frame with its tick at or after S - 6 T, symbol 0 alone in the window.
          frame_q <= BIN_FRAME_W'((reach_q + TICK_W'(unsigned'(15))) >> 4);
          acc_q <= ACC_W'(unsigned'(6)) * ACC_W'(reach_remainder) + ACC_W'(unsigned'(3));
          newest_q <= '0;
          window_q <= '0;
          window_q[0] <= symbol_entry;
          carrier_q <= '0;
          state_q <= ISSUE;
        end
        ISSUE: begin
          if (issue) begin
            frame_q   <= frame_q + 1'b1;
            carrier_q <= carrier_q + unsigned'(tbg_shaper_burst.offset);
            if (symbol_step) begin
              acc_q <= ACC_W'(acc_step - {1'b0, symbol_sixths_q});
              newest_q <= newest_q + 1'b1;
              window_q[0] <= symbol_entry;
              for (int i = 1; i < TBG_TAPS; i++) begin
                window_q[i] <= window_q[i-1];
              end
            end else begin
              acc_q <= ACC_W'(acc_step);
            end
            if (issue_last) begin
              state_q <= DRAIN;
            end
          end
        end
        DRAIN: begin
          if (occupancy_q == '0) begin
            state_q <= IDLE;
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (tbg_shaper_stop || tbg_shaper_start) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + 2'(issue) - 2'(fifo_pop);
    end
  end

  // STAGE TAGS
  // Stage s holds valid data where entry s - 1 is set. A stop clears the flags in flight, and
  // the issue into stage 1 excludes it.
  localparam int STAGES = 12;

  typedef struct packed {
    logic last;
    logic [BIN_FRAME_W-1:0] frame;
  } tag_t;

  tag_t issue_tag;
  tag_t last_tag;
  logic [STAGES-1:0] stage_valid_q;
  logic [STAGES-1:0][$bits(tag_t)-1:0] stage_tag_q;

  assign issue_tag = '{last: issue_last, frame: frame_q};
  assign last_tag  = tag_t'(stage_tag_q[STAGES-1]);

  jh_tag_shift #(
      .STAGES(STAGES),
      .TAG_W ($bits(tag_t))
  ) u_tag_shift (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue),
      .in_tag     (issue_tag),
      .flush      (tbg_shaper_stop),
      .stage_valid(stage_valid_q),
      .stage_tag  (stage_tag_q)
  );

  // STAGE 1: CAPTURE
  logic [ACC_W-1:0] s1_acc_q;
  logic [1:0] s1_rate_log_q;
  logic [OFFSET_W-1:0] s1_carrier_q;
  window_entry_t [TBG_TAPS-1:0] s1_window_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_acc_q      <= acc_q;
      s1_rate_log_q <= rate_log_q;
      s1_carrier_q  <= carrier_q;
      s1_window_q   <= window_q;
    end
  end

  // STAGE 2: PULSE PHASE AND CARRIER INDEX
  // p = floor((64 a + 125 D) / (250 D)), formed as ((a << (6 - log2 D)) + 125) / 250 with
  // the division replaced by a multiply that is exact over the whole range.
  localparam int SCALED_ACC_W = 14;
  localparam int RECIP_PROD_W = SCALED_ACC_W + 15;

  logic [SCALED_ACC_W-1:0] scaled_acc;
  logic [RECIP_PROD_W-1:0] reciprocal_product;
  logic [  TRIG_IDX_W-1:0] trig_index;

  assign scaled_acc = (SCALED_ACC_W'(s1_acc_q) << (3'd6 - {1'b0, s1_rate_log_q})) + SCALED_ACC_W'(unsigned'(125));
  assign reciprocal_product = RECIP_PROD_W'(scaled_acc) * RECIP_PROD_W'(unsigned'(RECIPROCAL_250));
  assign trig_index = TRIG_IDX_W'((s1_carrier_q + unsigned'(1 << 21)) >> 22);

  logic [PHASE_IDX_W-1:0] s2_phase_q;
  logic [TRIG_IDX_W-1:0] s2_trig_q;
  window_entry_t [TBG_TAPS-1:0] s2_window_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      s2_phase_q  <= PHASE_IDX_W'(reciprocal_product >> 22);
      s2_trig_q   <= trig_index;
      s2_window_q <= s1_window_q;
    end
  end

  // STAGE 3: PULSE ROW
  // The phase never exceeds 64, and the last row stands for any larger index so that the
  // read stays inside the table.
  function automatic logic [TBG_TAPS-1:0][TBG_COEF_W-1:0] pulse_row(
      input logic [PHASE_IDX_W-1:0] phase);
    pulse_row = PULSE[TBG_PHASES-1];
    for (int p = 0; p < TBG_PHASES - 1; p++) begin
      if (phase == PHASE_IDX_W'(unsigned'(p))) begin
        pulse_row = PULSE[p];
      end
    end
  endfunction

  logic [TBG_TAPS-1:0][TBG_COEF_W-1:0] s3_row_q;
  window_entry_t [TBG_TAPS-1:0] s3_window_q;
  logic [TRIG_IDX_W-1:0] s3_trig_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      s3_row_q    <= pulse_row(s2_phase_q);
      s3_window_q <= s2_window_q;
      s3_trig_q   <= s2_trig_q;
    end
  end

  // STAGE 4: SIGNED TAPS BY WEIGHT, FIRST ADDER LEVEL
  // Each rail keeps three tap sums, one per weight, so that the weights are applied once
  // after the sums instead of once per tap.
  localparam int WEIGHTS = 3;  // full, inner, outer
  localparam int HALF_TAPS = TBG_TAPS / 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t weighted_term(input rail_t rail, input weight_e weight,
                                         input logic [TBG_COEF_W-1:0] coef);
    sum_t value;
    value = SUM_W'($signed(coef));
    if (rail.weight != weight) begin
      return '0;
    end
    return rail.negative ? -value : value;
  endfunction

  sum_t term_re[WEIGHTS][TBG_TAPS];
  sum_t term_im[WEIGHTS][TBG_TAPS];

  always_comb begin
    for (int w = 0; w < WEIGHTS; w++) begin
      for (int i = 0; i < TBG_TAPS; i++) begin
        term_re[w][i] = weighted_term(s3_window_q[i].re, weight_e'(w + 1), s3_row_q[i]);
        term_im[w][i] = weighted_term(s3_window_q[i].im, weight_e'(w + 1), s3_row_q[i]);
      end
    end
  end

  sum_t s4_re_q[WEIGHTS][HALF_TAPS];
  sum_t s4_im_q[WEIGHTS][HALF_TAPS];
  logic [TRIG_IDX_W-1:0] s4_trig_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      s4_trig_q <= s3_trig_q;
      for (int w = 0; w < WEIGHTS; w++) begin
        for (int i = 0; i < HALF_TAPS; i++) begin
          s4_re_q[w][i] <= term_re[w][2*i] + term_re[w][2*i+1];
          s4_im_q[w][i] <= term_im[w][2*i] + term_im[w][2*i+1];
        end
      end
    end
  end

  // STAGE 5: TWO ADDER LEVELS
  sum_t s5_re_q[WEIGHTS][2];
  sum_t s5_im_q[WEIGHTS][2];
  logic [TRIG_IDX_W-1:0] s5_trig_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[3]) begin
      s5_trig_q <= s4_trig_q;
      for (int w = 0; w < WEIGHTS; w++) begin
        s5_re_q[w][0] <= s4_re_q[w][0] + s4_re_q[w][1] + s4_re_q[w][2];
        s5_re_q[w][1] <= s4_re_q[w][3] + s4_re_q[w][4] + s4_re_q[w][5];
        s5_im_q[w][0] <= s4_im_q[w][0] + s4_im_q[w][1] + s4_im_q[w][2];
        s5_im_q[w][1] <= s4_im_q[w][3] + s4_im_q[w][4] + s4_im_q[w][5];
      end
    end
  end

  // STAGE 6: TAP SUMS
  sum_t s6_re_q[WEIGHTS];
  sum_t s6_im_q[WEIGHTS];
  logic [TRIG_IDX_W-1:0] s6_trig_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[4]) begin
      s6_trig_q <= s5_trig_q;
      for (int w = 0; w < WEIGHTS; w++) begin
        s6_re_q[w] <= s5_re_q[w][0] + s5_re_q[w][1];
        s6_im_q[w] <= s5_im_q[w][0] + s5_im_q[w][1];
      end
    end
  end

  // STAGE 7: RAIL SUM
  // s = 256 s_full + W_inner s_inner + W_outer s_outer, the pulse sum over the symbol rails.
  typedef logic signed [RAIL_SUM_W-1:0] rail_sum_t;

  function automatic rail_sum_t rail_sum(input sum_t full, input sum_t inner, input sum_t outer,
                                         input logic [WEIGHT_W-1:0] weight_inner,
                                         input logic [WEIGHT_W-1:0] weight_outer);
    rail_sum_t full_part;
    rail_sum_t inner_part;
    rail_sum_t outer_part;
    full_part  = RAIL_SUM_W'(full) <<< 8;
    inner_part = RAIL_SUM_W'(inner) * RAIL_SUM_W'($signed({1'b0, weight_inner}));
    outer_part = RAIL_SUM_W'(outer) * RAIL_SUM_W'($signed({1'b0, weight_outer}));
    return full_part + inner_part + outer_part;
  endfunction

  rail_sum_t s7_re_q;
  rail_sum_t s7_im_q;
  logic [TRIG_IDX_W-1:0] s7_trig_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[5]) begin
      s7_trig_q <= s6_trig_q;
      s7_re_q <= rail_sum(s6_re_q[0], s6_re_q[1], s6_re_q[2], weight_inner_q[0], weight_outer_q[0]);
      s7_im_q <= rail_sum(s6_im_q[0], s6_im_q[1], s6_im_q[2], weight_inner_q[1], weight_outer_q[1]);
    end
  end

  // STAGE 8: LEVEL PRODUCTS BY HALVES OF L
  // L s is split into two 8-bit partial products so that no multiply here is deeper than
  // the carrier products.
  typedef logic signed [LEVEL_PART_W-1:0] level_part_t;

  typedef logic signed [LEVEL_HALF_W:0] level_half_t;

  level_half_t level_high[RAILS];
  level_half_t level_low [RAILS];

  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      level_high[r] = $signed({1'b0, level_q[r][TBG_LEVEL_W-1:LEVEL_HALF_W]});
      level_low[r]  = $signed({1'b0, level_q[r][LEVEL_HALF_W-1:0]});
    end
  end

  level_part_t s8_re_high_q;
  level_part_t s8_re_low_q;
  level_part_t s8_im_high_q;
  level_part_t s8_im_low_q;
  logic [TRIG_IDX_W-1:0] s8_trig_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[6]) begin
      s8_trig_q    <= s7_trig_q;
      s8_re_high_q <= LEVEL_PART_W'(s7_re_q) * LEVEL_PART_W'(level_high[0]);
      s8_re_low_q  <= LEVEL_PART_W'(s7_re_q) * LEVEL_PART_W'(level_low[0]);
      s8_im_high_q <= LEVEL_PART_W'(s7_im_q) * LEVEL_PART_W'(level_high[1]);
      s8_im_low_q  <= LEVEL_PART_W'(s7_im_q) * LEVEL_PART_W'(level_low[1]);
    end
  end

  // STAGE 9: SCALED SAMPLE AND CARRIER TABLE READ
  // v = (L s + 2^18) >> 19
  function automatic logic signed [SCALED_W-1:0] scaled(input level_part_t high,
                                                        input level_part_t low);
    logic signed [LEVEL_PROD_W-1:0] product;
    product = (LEVEL_PROD_W'(high) <<< LEVEL_HALF_W) + LEVEL_PROD_W'(low) + LEVEL_PROD_W'(1 << 18);
    return SCALED_W'(product >>> 19);
  endfunction

  function automatic logic signed [TBG_TRIG_W-1:0] sine(input logic [TRIG_IDX_W-1:0] angle);
    logic [8:0] address;
    logic [TBG_TRIG_W-1:0] magnitude;
    address   = angle[8] ? 9'd256 - {1'b0, angle[7:0]} : {1'b0, angle[7:0]};
    magnitude = SINE[address];
    return angle[9] ? -$signed(magnitude) : $signed(magnitude);
  endfunction

  logic signed [  SCALED_W-1:0] s9_re_q;
  logic signed [  SCALED_W-1:0] s9_im_q;
  logic signed [TBG_TRIG_W-1:0] s9_cos_q;
  logic signed [TBG_TRIG_W-1:0] s9_sin_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[7]) begin
      s9_re_q  <= scaled(s8_re_high_q, s8_re_low_q);
      s9_im_q  <= scaled(s8_im_high_q, s8_im_low_q);
      s9_cos_q <= sine(s8_trig_q + TRIG_IDX_W'(unsigned'(256)));
      s9_sin_q <= sine(s8_trig_q);
    end
  end

  // STAGE 10: CARRIER PRODUCTS BY PARTS OF THE SCALED SAMPLE
  // Each product v e is taken as v_high e 2^9 + v_low e, with v_high signed and v_low the
  // unsigned low 9 bits, which keeps the multiplies at 10 by 16 bits.
  typedef logic signed [CARRIER_PART_W-1:0] carrier_part_t;
  typedef logic signed [SCALED_PART_W-1:0] scaled_part_t;

  function automatic scaled_part_t scaled_part(input logic signed [SCALED_W-1:0] value,
                                               input logic high);
    if (high) begin
      return $signed(value[SCALED_W-1:SCALED_LOW_W]);
    end
    return $signed({1'b0, value[SCALED_LOW_W-1:0]});
  endfunction

  scaled_part_t re_part[2];  // high, low
  scaled_part_t im_part[2];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      re_part[h] = scaled_part(s9_re_q, h == 0);
      im_part[h] = scaled_part(s9_im_q, h == 0);
    end
  end

  carrier_part_t s10_re_cos_q[2];  // high, low
  carrier_part_t s10_im_sin_q[2];
  carrier_part_t s10_re_sin_q[2];
  carrier_part_t s10_im_cos_q[2];

  always_ff @(posedge clk) begin
    if (stage_valid_q[8]) begin
      for (int h = 0; h < 2; h++) begin
        s10_re_cos_q[h] <= CARRIER_PART_W'(re_part[h]) * CARRIER_PART_W'(s9_cos_q);
        s10_im_sin_q[h] <= CARRIER_PART_W'(im_part[h]) * CARRIER_PART_W'(s9_sin_q);
        s10_re_sin_q[h] <= CARRIER_PART_W'(re_part[h]) * CARRIER_PART_W'(s9_sin_q);
        s10_im_cos_q[h] <= CARRIER_PART_W'(im_part[h]) * CARRIER_PART_W'(s9_cos_q);
      end
    end
  end

  // STAGE 11: ROTATED SAMPLE
  typedef logic signed [ROT_SUM_W-1:0] rot_sum_t;

  function automatic rot_sum_t joined(input carrier_part_t high, input carrier_part_t low);
    return (ROT_SUM_W'(high) <<< SCALED_LOW_W) + ROT_SUM_W'(low);
  endfunction

  rot_sum_t re_cos;
  rot_sum_t im_sin;
  rot_sum_t re_sin;
  rot_sum_t im_cos;
  rot_sum_t s11_re_q;
  rot_sum_t s11_im_q;

  assign re_cos = joined(s10_re_cos_q[0], s10_re_cos_q[1]);
  assign im_sin = joined(s10_im_sin_q[0], s10_im_sin_q[1]);
  assign re_sin = joined(s10_re_sin_q[0], s10_re_sin_q[1]);
  assign im_cos = joined(s10_im_cos_q[0], s10_im_cos_q[1]);

  always_ff @(posedge clk) begin
    if (stage_valid_q[9]) begin
      s11_re_q <= re_cos - im_sin;
      s11_im_q <= re_sin + im_cos;
    end
  end

  // STAGE 12: ROUNDED AND SATURATED
  function automatic logic signed [BIN_W-1:0] round_saturate(input rot_sum_t value);
    rot_sum_t shifted;
    shifted = (value + ROT_SUM_W'(1 << 14)) >>> 15;
    if (shifted > ROT_SUM_W'(OUT_MAX)) begin
      return BIN_W'(OUT_MAX);
    end else if (shifted < -ROT_SUM_W'(OUT_MAX + 1)) begin
      return BIN_W'(-(OUT_MAX + 1));
    end
    return BIN_W'(shifted);
  endfunction

  jh_bin_cplx_t s12_data_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[10]) begin
      s12_data_q.re <= round_saturate(s11_re_q);
      s12_data_q.im <= round_saturate(s11_im_q);
    end
  end

  // OUTPUT FIFO
  // The pipe runs ahead of the channelizer, so a burst's next sample is always waiting when
  // its bin comes round again eight cycles later. Two entries cover the pipe's twelve cycles.
  typedef struct packed {
    logic [BIN_FRAME_W-1:0] frame;
    logic last;
    jh_bin_cplx_t data;
  } fifo_entry_t;

  fifo_entry_t [FIFO_DEPTH-1:0] fifo_q;
  logic [1:0] fifo_count_q;
  logic [0:0] push_index;

  assign push_index = 1'(fifo_count_q - 2'(fifo_pop));

  assign fifo_push  = stage_valid_q[STAGES-1] && !tbg_shaper_stop;
  assign fifo_pop   = tbg_shaper_pop && (fifo_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
    end else if (tbg_shaper_stop || tbg_shaper_start) begin
      fifo_count_q <= '0;
    end else begin
      fifo_count_q <= fifo_count_q + 2'(fifo_push) - 2'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      fifo_q[0] <= fifo_q[1];
    end
    if (fifo_push) begin
      fifo_q[push_index] <= '{frame: last_tag.frame, last: last_tag.last, data: s12_data_q};
    end
  end

  assign shaper_tbg_valid = fifo_count_q != '0;
  assign shaper_tbg_frame = fifo_q[0].frame;
  assign shaper_tbg_last  = fifo_q[0].last;
  assign shaper_tbg_data  = fifo_q[0].data;

endmodule
