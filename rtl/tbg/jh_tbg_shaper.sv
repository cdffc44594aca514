// Root-raised-cosine shaping of the test burst to bin samples, with level and carrier offset.
module jh_tbg_shaper
  import jh_pkg::*;
  import jh_tbg_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tbg_shaper_start,
    input logic tbg_shaper_stop,
    // The burst record also carries the symbol source's fields, and QPSK takes two of the
    // symbol bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_tbg_burst_t tbg_shaper_burst,

    input  logic                        symbols_shaper_valid,
    input  logic [MAX_BITS_PER_SYM-1:0] symbols_shaper_bits,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int SUM_W = 14;
  // A pulse row sums to at most 4,095 in magnitude, so the level product stays within 29 bits
  // and the scaled sample within 18.
  localparam int LEVEL_PROD_W = 29;
  localparam int SCALED_W = 18;
  localparam int ROT_W = SCALED_W + TBG_TRIG_W;
  localparam int OUT_MAX = (1 << (BIN_W - 1)) - 1;
  localparam int FIFO_DEPTH = 2;
  localparam logic [ACC_W-1:0] FRAME_STEP = ACC_W'(96);  // 16 ticks in sixths
  localparam int RECIPROCAL_250 = 16778;  // 2^22 / 250 rounded up, exact below 21,399

  typedef struct packed {
    logic valid;  // symbol inside the burst
    logic [1:0] bits;
  } window_entry_t;

  typedef enum logic [2:0] {
    IDLE,
    LOAD,
    SETUP,
    ISSUE,
    DRAIN
  } state_e;

  // BURST TIMING
  logic [1:0] rate_log_q;  // log2 D
  logic [ACC_W-1:0] symbol_sixths_q;  // 250 D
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

  assign first_tick_reach = start_q + TICK_W'(unsigned'(241)) - TICK_W'(symbol_sixths_q);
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
          window_q[0] <= '{valid: symbols_shaper_valid, bits: symbols_shaper_bits[1:0]};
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
              window_q[0] <= '{valid: symbols_shaper_valid, bits: symbols_shaper_bits[1:0]};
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
  // Stage s takes entry s - 1. A stop clears the flags in flight, and the issue into stage 1
  // excludes it.
  localparam int STAGES = 10;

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

  // STAGE 3: TABLE READS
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

  function automatic logic signed [TBG_TRIG_W-1:0] sine(input logic [TRIG_IDX_W-1:0] angle);
    logic [8:0] address;
    logic [TBG_TRIG_W-1:0] magnitude;
    address   = angle[8] ? 9'd256 - {1'b0, angle[7:0]} : {1'b0, angle[7:0]};
    magnitude = SINE[address];
    return angle[9] ? -$signed(magnitude) : $signed(magnitude);
  endfunction

  logic [TBG_TAPS-1:0][TBG_COEF_W-1:0] s3_row_q;
  window_entry_t [TBG_TAPS-1:0] s3_window_q;
  logic signed [TBG_TRIG_W-1:0] s3_cos_q;
  logic signed [TBG_TRIG_W-1:0] s3_sin_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      s3_row_q    <= pulse_row(s2_phase_q);
      s3_window_q <= s2_window_q;
      s3_cos_q    <= sine(s2_trig_q + TRIG_IDX_W'(unsigned'(256)));
      s3_sin_q    <= sine(s2_trig_q);
    end
  end

  // STAGE 4: SIGNED TAPS, FIRST ADDER LEVEL
  localparam int HALF_TAPS = TBG_TAPS / 2;
  logic signed [SUM_W-1:0] term_re[TBG_TAPS];
  logic signed [SUM_W-1:0] term_im[TBG_TAPS];

  always_comb begin
    for (int i = 0; i < TBG_TAPS; i++) begin
      logic signed [SUM_W-1:0] coef;
      coef = SUM_W'($signed(s3_row_q[i]));
      term_re[i] = '0;
      term_im[i] = '0;
      if (s3_window_q[i].valid) begin
        term_re[i] = s3_window_q[i].bits[0] ? -coef : coef;
        term_im[i] = s3_window_q[i].bits[1] ? -coef : coef;
      end
    end
  end

  logic signed [SUM_W-1:0] s4_re_q[HALF_TAPS];
  logic signed [SUM_W-1:0] s4_im_q[HALF_TAPS];
  logic signed [TBG_TRIG_W-1:0] s4_cos_q;
  logic signed [TBG_TRIG_W-1:0] s4_sin_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      s4_cos_q <= s3_cos_q;
      s4_sin_q <= s3_sin_q;
      for (int i = 0; i < HALF_TAPS; i++) begin
        s4_re_q[i] <= term_re[2*i] + term_re[2*i+1];
        s4_im_q[i] <= term_im[2*i] + term_im[2*i+1];
      end
    end
  end

  // STAGE 5: TWO ADDER LEVELS
  logic signed [SUM_W-1:0] s5_re_q[2];
  logic signed [SUM_W-1:0] s5_im_q[2];
  logic signed [TBG_TRIG_W-1:0] s5_cos_q;
  logic signed [TBG_TRIG_W-1:0] s5_sin_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[3]) begin
      s5_cos_q   <= s4_cos_q;
      s5_sin_q   <= s4_sin_q;
      s5_re_q[0] <= s4_re_q[0] + s4_re_q[1] + s4_re_q[2];
      s5_re_q[1] <= s4_re_q[3] + s4_re_q[4] + s4_re_q[5];
      s5_im_q[0] <= s4_im_q[0] + s4_im_q[1] + s4_im_q[2];
      s5_im_q[1] <= s4_im_q[3] + s4_im_q[4] + s4_im_q[5];
    end
  end

  // STAGE 6: PULSE SUM
  logic signed [SUM_W-1:0] s6_re_q;
  logic signed [SUM_W-1:0] s6_im_q;
  logic signed [TBG_TRIG_W-1:0] s6_cos_q;
  logic signed [TBG_TRIG_W-1:0] s6_sin_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[4]) begin
      s6_cos_q <= s5_cos_q;
      s6_sin_q <= s5_sin_q;
      s6_re_q  <= s5_re_q[0] + s5_re_q[1];
      s6_im_q  <= s5_im_q[0] + s5_im_q[1];
    end
  end

  // STAGE 7: LEVEL
  logic signed [LEVEL_PROD_W-1:0] s7_re_q;
  logic signed [LEVEL_PROD_W-1:0] s7_im_q;
  logic signed [TBG_TRIG_W-1:0] s7_cos_q;
  logic signed [TBG_TRIG_W-1:0] s7_sin_q;
  logic signed [TBG_LEVEL_W:0] level;

  assign level = $signed({1'b0, tbg_shaper_burst.level});

  always_ff @(posedge clk) begin
    if (stage_valid_q[5]) begin
      s7_cos_q <= s6_cos_q;
      s7_sin_q <= s6_sin_q;
      s7_re_q  <= LEVEL_PROD_W'(s6_re_q) * LEVEL_PROD_W'(level);
      s7_im_q  <= LEVEL_PROD_W'(s6_im_q) * LEVEL_PROD_W'(level);
    end
  end

  // STAGE 8: ROUND TO THE SCALED SAMPLE
  logic signed [  SCALED_W-1:0] s8_re_q;
  logic signed [  SCALED_W-1:0] s8_im_q;
  logic signed [TBG_TRIG_W-1:0] s8_cos_q;
  logic signed [TBG_TRIG_W-1:0] s8_sin_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[6]) begin
      s8_cos_q <= s7_cos_q;
      s8_sin_q <= s7_sin_q;
      s8_re_q  <= SCALED_W'((s7_re_q + LEVEL_PROD_W'(1 << 10)) >>> 11);
      s8_im_q  <= SCALED_W'((s7_im_q + LEVEL_PROD_W'(1 << 10)) >>> 11);
    end
  end

  // STAGE 9: CARRIER PRODUCTS
  logic signed [ROT_W-1:0] s9_re_cos_q;
  logic signed [ROT_W-1:0] s9_im_sin_q;
  logic signed [ROT_W-1:0] s9_re_sin_q;
  logic signed [ROT_W-1:0] s9_im_cos_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[7]) begin
      s9_re_cos_q <= ROT_W'(s8_re_q) * ROT_W'(s8_cos_q);
      s9_im_sin_q <= ROT_W'(s8_im_q) * ROT_W'(s8_sin_q);
      s9_re_sin_q <= ROT_W'(s8_re_q) * ROT_W'(s8_sin_q);
      s9_im_cos_q <= ROT_W'(s8_im_q) * ROT_W'(s8_cos_q);
    end
  end

  // STAGE 10: ROTATED SAMPLE, ROUNDED AND SATURATED
  localparam int ROT_SUM_W = ROT_W + 1;

  function automatic logic signed [BIN_W-1:0] round_saturate(
      input logic signed [ROT_SUM_W-1:0] value);
    logic signed [ROT_SUM_W-1:0] shifted;
    shifted = (value + ROT_SUM_W'(1 << 14)) >>> 15;
    if (shifted > ROT_SUM_W'(OUT_MAX)) begin
      return BIN_W'(OUT_MAX);
    end else if (shifted < -ROT_SUM_W'(OUT_MAX + 1)) begin
      return BIN_W'(-(OUT_MAX + 1));
    end
    return BIN_W'(shifted);
  endfunction

  jh_bin_cplx_t s10_data_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[8]) begin
      s10_data_q.re <= round_saturate(
          ROT_SUM_W'($signed(s9_re_cos_q)) - ROT_SUM_W'($signed(s9_im_sin_q))
      );
      s10_data_q.im <= round_saturate(
          ROT_SUM_W'($signed(s9_re_sin_q)) + ROT_SUM_W'($signed(s9_im_cos_q))
      );
    end
  end

  // OUTPUT FIFO
  // The pipe runs ahead of the channelizer, so a burst's next sample is always waiting when
  // its bin comes round again eight cycles later. Two entries cover the pipe's ten cycles.
  typedef struct packed {
    logic [BIN_FRAME_W-1:0] frame;
    logic last;
    jh_bin_cplx_t data;
  } fifo_entry_t;

  fifo_entry_t [FIFO_DEPTH-1:0] fifo_q;
  logic [1:0] fifo_count_q;
  logic [0:0] push_index;

  assign push_index = 1'(fifo_count_q - 2'(fifo_pop));

  assign fifo_push  = stage_valid_q[9] && !tbg_shaper_stop;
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
      fifo_q[push_index] <= '{
          frame: last_tag.frame,
          last: last_tag.last,
          data: s10_data_q
      };
    end
  end

  assign shaper_tbg_valid = fifo_count_q != '0;
  assign shaper_tbg_frame = fifo_q[0].frame;
  assign shaper_tbg_last  = fifo_q[0].last;
  assign shaper_tbg_data  = fifo_q[0].data;

endmodule
