// One select pipe: eight time-shared contexts, mixer, half-bands and matched filter.
module jh_select_pipe
  import jh_pkg::*;
  import jh_select_pkg::*;
#(
    parameter int PIPE = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic                           buffer_pipe_read_valid,
    input  logic         [     SLOT_W-1:0] buffer_pipe_read_slot,
    input  logic         [FRAME_NUM_W-1:0] buffer_pipe_read_frame,
    output logic         [  BIN_IDX_W-1:0] pipe_buffer_bin,
    input  jh_bin_cplx_t                   buffer_pipe_sample,

    // Only tick bits 24:1 and the arm fields a context keeps are used.
    // verilator lint_off UNUSEDSIGNAL
    input logic    [TICK_W-1:0] plan_all_tick,
    input logic                 plan_all_arm_valid,
    input jh_arm_t              plan_all_arm,
    // verilator lint_on UNUSEDSIGNAL
    input logic                 plan_all_release_valid,
    input logic    [ CTX_W-1:0] plan_all_release_ctx,

    output logic           pipe_all_valid,
    output jh_sel_sample_t pipe_all_sample,

    output logic            pipe_hold_valid,
    output jh_wide_sample_t pipe_hold_sample,

    output logic pipe_front_active
);

  localparam int BASE_W = 18;
  localparam int NCO_INDEX_W = 10;
  localparam int MULT_W = 8;
  localparam logic [PIPE_W-1:0] PipeId = PIPE_W'(unsigned'(PIPE));
  localparam logic [FRAC_W-1:0] FracWrapTwice = FRAC_W'(2 * POS_SAMPLE - POS_STEP);
  localparam logic [FRAC_W-1:0] FracWrapOnce = FRAC_W'(POS_STEP - POS_SAMPLE);
  localparam logic [WAIT_W-1:0] WaitOne = WAIT_W'(1);
  localparam logic [WAIT_W-1:0] WaitTwo = WAIT_W'(2);
  localparam logic [WAIT_W-1:0] WaitStart = WAIT_W'(17);  // output 0 waits for sample m + 16
  localparam logic [TAIL_W-1:0] TailStart = TAIL_W'(WIDE_TAIL);
  localparam logic [TAIL_W-1:0] TailOne = TAIL_W'(1);
  localparam int LEAD_W = 8;
  localparam logic [LEAD_W-1:0] MarginFrames = LEAD_W'(START_MARGIN_FRAMES);
  localparam logic [MULT_W-1:0] ThirdScale = MULT_W'(171);
  localparam logic [1:0] LastRate = 2'd3;
  localparam int POS_W = 15;
  localparam int DIFF_W = KEY_W;
  // Frames of lead for rate codes 0 to 3, and the same plus 6 (D - 1) for the centre delays of
  // the half-bands in use. The lead is taken from the arm below the limit.
  localparam logic [3:0][LEAD_W-1:0] HistoryLead = {
    8'(HISTORY_FRAMES[3]), 8'(HISTORY_FRAMES[2]), 8'(HISTORY_FRAMES[1]), 8'(HISTORY_FRAMES[0])
  };
  localparam logic [3:0][LEAD_W-1:0] HalfbandAdvance = {8'd0, 8'd6, 8'd18, 8'd42};
  // A lead taken from the arm is cut to a multiple of D, which keeps the wideband grid at the
  // same phase against the open tick as a full lead (every HISTORY_FRAMES entry is one).
  localparam logic [3:0][LEAD_W-1:0] LeadMask = {8'hff, 8'hfe, 8'hfc, 8'hf8};
  localparam logic [3:0][LEAD_W-1:0] HistoryAdvanced = {
    8'(HISTORY_FRAMES[3]),
    8'(HISTORY_FRAMES[2] + 6),
    8'(HISTORY_FRAMES[1] + 18),
    8'(HISTORY_FRAMES[0] + 42)
  };
  localparam logic [3:0][LEAD_W-1:0] AheadLimit = {
    8'(HISTORY_FRAMES[3] - START_MARGIN_FRAMES),
    8'(HISTORY_FRAMES[2] - START_MARGIN_FRAMES),
    8'(HISTORY_FRAMES[1] - START_MARGIN_FRAMES),
    8'(HISTORY_FRAMES[0] - START_MARGIN_FRAMES)
  };
  // 48 r + 11544 for the position of the open tick inside its frame
  localparam logic [15:0][13:0] LowBase = {
    14'd12264,
    14'd12216,
    14'd12168,
    14'd12120,
    14'd12072,
    14'd12024,
    14'd11976,
    14'd11928,
    14'd11880,
    14'd11832,
    14'd11784,
    14'd11736,
    14'd11688,
    14'd11640,
    14'd11592,
    14'd11544
  };
  // The close is moved out by SEL_FLUSH output steps of 125 D / 6 ticks. Sample m - 1 lies
  // before the close, so the first sample at or after the moved close is exactly m + SEL_FLUSH.
  localparam logic [REMAIN_W-1:0] FlushSpan = REMAIN_W'(SEL_FLUSH * 125);

  typedef jh_bin_cplx_t [HB_TAPS-1:0] hb_window_t;
  typedef jh_bin_cplx_t [HB_LINE-1:0] hb_line_t;
  typedef jh_bin_cplx_t [RRC_TAPS-1:0] rrc_window_t;
  typedef jh_bin_cplx_t [RRC_LINE-1:0] rrc_line_t;

  // CONTEXT STATE
  ctx_t [SLOTS_PER_PIPE-1:0] ctx_q;
  logic [SLOTS_PER_PIPE-1:0][KEY_W-1:0] open_key_q;
  logic [SLOTS_PER_PIPE-1:0][KEY_W-1:0] close_key_q;
  logic [SLOTS_PER_PIPE-1:0] aperture_q;
  jh_bin_cplx_t [SLOTS_PER_PIPE-1:0][HB_STAGES:0] pending_q;

  logic arm_hit;
  logic release_hit;
  logic [SLOT_W-1:0] release_slot;

  assign arm_hit = plan_all_arm_valid && (plan_all_arm.ctx[CTX_W-1:SLOT_W] == PipeId);
  assign release_hit = plan_all_release_valid && (plan_all_release_ctx[CTX_W-1:SLOT_W] == PipeId);
  assign release_slot = plan_all_release_ctx[SLOT_W-1:0];

  // ARM STAGE 1
  logic arm_valid_a1;
  logic [SLOT_W-1:0] arm_slot_a1;
  jh_rate_e arm_rate_a1;
  logic [BIN_IDX_W-1:0] arm_bin_a1;
  logic [OFFSET_W-1:0] arm_offset_a1;
  logic [FRAME_NUM_W-1:0] arm_frame_a1;
  logic [FRAME_NUM_W-1:0] arm_ahead_a1;  // frames from the arm to the open
  logic [3:0] arm_open_low_a1;
  logic [DIFF_W-1:0] arm_span_a1;
  logic [KEY_W-1:0] arm_open_key_a1;
  logic [KEY_W-1:0] arm_close_key_a1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_a1 <= 1'b0;
    end else begin
      arm_valid_a1 <= arm_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (arm_hit) begin
      arm_slot_a1      <= plan_all_arm.ctx[SLOT_W-1:0];
      arm_rate_a1      <= plan_all_arm.entry.rate;
      arm_bin_a1       <= plan_all_arm.entry.bin;
      arm_offset_a1    <= $unsigned(plan_all_arm.entry.offset);
      arm_frame_a1     <= plan_all_arm.open_tick[FRAME_NUM_W+3:4];
      arm_ahead_a1     <= plan_all_arm.open_tick[FRAME_NUM_W+3:4] - plan_all_tick[FRAME_NUM_W+3:4];
      arm_open_low_a1  <= plan_all_arm.open_tick[3:0];
      arm_span_a1      <= plan_all_arm.close_tick[DIFF_W-1:0] - plan_all_arm.open_tick[DIFF_W-1:0];
      arm_open_key_a1  <= plan_all_arm.open_tick[KEY_W:1];
      arm_close_key_a1 <= plan_all_arm.close_tick[KEY_W:1] + KEY_W'(plan_all_arm.close_tick[0]);
    end
  end

  // ARM STAGE 2
  // The lead is the history the rate needs, or as much of it as the frames after the arm allow.
  logic [LEAD_W-1:0] ahead_plus_a1;
  logic [LEAD_W-1:0] ahead_advanced_a1;
  logic use_ahead_a1;
  logic [REMAIN_W-1:0] flush_span_a1;
  logic [REMAIN_W-1:0] remaining_a1;
  logic arm_valid_a2;
  logic [SLOT_W-1:0] arm_slot_a2;
  jh_rate_e arm_rate_a2;
  logic [BIN_IDX_W-1:0] arm_bin_a2;
  logic [OFFSET_W-1:0] arm_offset_a2;
  logic [FRAME_NUM_W-1:0] arm_frame_a2;
  logic [3:0] arm_open_low_a2;
  logic [LEAD_W-1:0] arm_lead_a2;
  logic [LEAD_W-1:0] arm_lead_advanced_a2;
  logic signed [REMAIN_W-1:0] arm_remaining_a2;
  logic [KEY_W-1:0] arm_open_key_a2;
  logic [KEY_W-1:0] arm_close_key_a2;

  assign ahead_plus_a1 = (LEAD_W'(arm_ahead_a1) + MarginFrames) & LeadMask[arm_rate_a1];
  assign ahead_advanced_a1 = ahead_plus_a1 + HalfbandAdvance[arm_rate_a1];
  assign use_ahead_a1 = arm_ahead_a1 < FRAME_NUM_W'(AheadLimit[arm_rate_a1]);
  assign flush_span_a1 = FlushSpan << (LastRate - 2'(arm_rate_a1));
  assign remaining_a1 = (REMAIN_W'(arm_span_a1) << 2) + (REMAIN_W'(arm_span_a1) << 1) + flush_span_a1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_a2 <= 1'b0;
    end else begin
      arm_valid_a2 <= arm_valid_a1;
    end
  end

  always_ff @(posedge clk) begin
    if (arm_valid_a1) begin
      arm_slot_a2          <= arm_slot_a1;
      arm_rate_a2          <= arm_rate_a1;
      arm_bin_a2           <= arm_bin_a1;
      arm_offset_a2        <= arm_offset_a1;
      arm_frame_a2         <= arm_frame_a1;
      arm_open_low_a2      <= arm_open_low_a1;
      arm_lead_a2          <= use_ahead_a1 ? ahead_plus_a1 : HistoryLead[arm_rate_a1];
      arm_lead_advanced_a2 <= use_ahead_a1 ? ahead_advanced_a1 : HistoryAdvanced[arm_rate_a1];
      arm_remaining_a2     <= $signed(remaining_a1);
      arm_open_key_a2      <= arm_open_key_a1;
      arm_close_key_a2     <= arm_close_key_a1;
    end
  end

  // ARM STAGE 3
  // Output 0 lies (48 r + 11544 + 4608 (D - 1)) / D units into the first sample, where r is open
  // mod 16 plus 16 per frame of lead. The half-band term is 768 x 6 (D - 1), so it joins the lead.
  logic [BASE_W-1:0] base_a2;
  logic arm_valid_a3;
  logic [SLOT_W-1:0] arm_slot_a3;
  jh_rate_e arm_rate_a3;
  logic [BIN_IDX_W-1:0] arm_bin_a3;
  logic [OFFSET_W-1:0] arm_offset_a3;
  logic [FRAME_NUM_W-1:0] arm_frame_a3;
  logic [POS_W-1:0] arm_position_a3;
  logic signed [REMAIN_W-1:0] arm_remaining_a3;
  logic [KEY_W-1:0] arm_open_key_a3;
  logic [KEY_W-1:0] arm_close_key_a3;

  assign base_a2 = BASE_W'(LowBase[arm_open_low_a2]) + (BASE_W'(arm_lead_advanced_a2) << 9)
      + (BASE_W'(arm_lead_advanced_a2) << 8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_a3 <= 1'b0;
    end else begin
      arm_valid_a3 <= arm_valid_a2;
    end
  end

  always_ff @(posedge clk) begin
    if (arm_valid_a2) begin
      arm_slot_a3      <= arm_slot_a2;
      arm_rate_a3      <= arm_rate_a2;
      arm_bin_a3       <= arm_bin_a2;
      arm_offset_a3    <= arm_offset_a2;
      arm_frame_a3     <= arm_frame_a2 - FRAME_NUM_W'(arm_lead_a2);
      arm_position_a3  <= POS_W'(base_a2 >> (LastRate - 2'(arm_rate_a2)));
      arm_remaining_a3 <= arm_remaining_a2;
      arm_open_key_a3  <= arm_open_key_a2;
      arm_close_key_a3 <= arm_close_key_a2;
    end
  end

  // ARM STAGE 4
  // The whole sample count is position / 768, taken as (position / 256) x 171 / 512.
  logic [POS_W-9:0] position_high;
  logic [POS_W+MULT_W-9:0] position_scaled;
  logic arm_valid_a4;
  logic [SLOT_W-1:0] arm_slot_a4;
  jh_rate_e arm_rate_a4;
  logic [BIN_IDX_W-1:0] arm_bin_a4;
  logic [OFFSET_W-1:0] arm_offset_a4;
  logic [FRAME_NUM_W-1:0] arm_frame_a4;
  logic [POS_W-1:0] arm_position_a4;
  logic [WAIT_W-1:0] arm_whole_a4;
  logic signed [REMAIN_W-1:0] arm_remaining_a4;
  logic [KEY_W-1:0] arm_open_key_a4;
  logic [KEY_W-1:0] arm_close_key_a4;
  logic [FRAC_W-1:0] arm_frac_a4;

  assign position_high = arm_position_a3[POS_W-1:8];
  assign position_scaled = (POS_W + MULT_W - 8)'(position_high) * (POS_W + MULT_W - 8)'(ThirdScale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_a4 <= 1'b0;
    end else begin
      arm_valid_a4 <= arm_valid_a3;
    end
  end

  always_ff @(posedge clk) begin
    if (arm_valid_a3) begin
      arm_slot_a4      <= arm_slot_a3;
      arm_rate_a4      <= arm_rate_a3;
      arm_bin_a4       <= arm_bin_a3;
      arm_offset_a4    <= arm_offset_a3;
      arm_frame_a4     <= arm_frame_a3;
      arm_position_a4  <= arm_position_a3;
      arm_whole_a4     <= WAIT_W'(position_scaled >> 9);
      arm_remaining_a4 <= arm_remaining_a3;
      arm_open_key_a4  <= arm_open_key_a3;
      arm_close_key_a4 <= arm_close_key_a3;
    end
  end

  assign arm_frac_a4 = FRAC_W'(arm_position_a4 - ((POS_W'(arm_whole_a4) << 9) + (POS_W'(arm_whole_a4) << 8)));

  ctx_t arm_ctx;

  always_comb begin
    arm_ctx             = '0;
    arm_ctx.state       = CTX_ARMED;
    arm_ctx.rate        = arm_rate_a4;
    arm_ctx.bin         = arm_bin_a4;
    arm_ctx.offset      = arm_offset_a4;
    arm_ctx.start_frame = arm_frame_a4;
    arm_ctx.wait_count  = arm_whole_a4 + WaitStart;
    arm_ctx.frac        = arm_frac_a4;
    arm_ctx.remaining   = arm_remaining_a4;
    arm_ctx.wide_index  = '0 - (SAMPLE_IDX_W + 1)'(arm_whole_a4);
  end

  // SCHEDULE
  logic [FRAME_NUM_W-1:0] frame_lag;
  logic start_c0;
  logic process_c0;
  logic process_c1;
  logic first_c1;
  logic [SLOT_W-1:0] slot_c1;
  ctx_t ctx_c1_q;

  assign frame_lag = buffer_pipe_read_frame - ctx_q[buffer_pipe_read_slot].start_frame;
  assign start_c0 = (ctx_q[buffer_pipe_read_slot].state == CTX_ARMED) && !frame_lag[FRAME_NUM_W-1];
  assign process_c0 = buffer_pipe_read_valid && ((ctx_q[buffer_pipe_read_slot].state == CTX_RUNNING) || start_c0);
  assign pipe_buffer_bin = ctx_q[buffer_pipe_read_slot].bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      process_c1 <= 1'b0;
    end else begin
      process_c1 <= process_c0;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pipe_read_valid) begin
      first_c1 <= start_c0;
      slot_c1  <= buffer_pipe_read_slot;
    end
  end

  // DELAY LINES
  logic [LINE_WORD_W-1:0] line_read;
  line_word_t line_old;
  line_word_t line_new;

  jh_ram_1r1w #(
      .DEPTH(SLOTS_PER_PIPE),
      .WIDTH(LINE_WORD_W)
  ) u_lines (
      .clk    (clk),
      .wr_en  (process_c1),
      .wr_addr(slot_c1),
      .wr_data(line_new),
      .rd_en  (buffer_pipe_read_valid),
      .rd_addr(buffer_pipe_read_slot),
      .rd_data(line_read)
  );

  // A context's first frame sees cleared lines, so nothing from its previous burst leaks in.
  assign line_old = first_c1 ? '0 : line_word_t'(line_read);

  // CONTEXT UPDATE
  ctx_t ctx_c1;
  ctx_t ctx_next;
  jh_bin_cplx_t [HB_STAGES:0] pending_c1;
  logic [HB_STAGES:1] stage_input;
  logic [HB_STAGES:1] stage_output;
  logic [1:0] stage_count;
  logic rrc_input;
  jh_bin_cplx_t rrc_sample;
  logic emit;
  logic last;
  logic wide_valid;
  logic wide_last;
  logic wrap_twice;
  jh_bin_cplx_t [HB_STAGES:1][HB_TAPS-1:0] halfband_window;
  jh_bin_cplx_t [RRC_TAPS-1:0] rrc_window;

  assign ctx_c1 = ctx_c1_q;
  assign pending_c1 = pending_q[slot_c1];
  assign stage_count = LastRate - 2'(ctx_c1.rate);
  assign rrc_input = ctx_c1.pending_valid[stage_count];
  assign rrc_sample = pending_c1[stage_count];
  assign emit = process_c1 && rrc_input && !ctx_c1.ending && (ctx_c1.wait_count == WaitOne);
  assign last = emit && (ctx_c1.remaining <= 0);
  assign wide_valid = process_c1 && rrc_input && !ctx_c1.wide_index[SAMPLE_IDX_W];
  assign wide_last = wide_valid && ctx_c1.ending && (ctx_c1.tail_count == TailOne);
  assign wrap_twice = ctx_c1.frac >= FracWrapTwice;

  always_comb begin
    for (int j = 1; j <= HB_STAGES; j++) begin
      stage_input[j] = (j <= int'(stage_count)) && ctx_c1.pending_valid[j-1];
      stage_output[j] = stage_input[j] && ctx_c1.parity[j];
      halfband_window[j] = hb_window_t'({line_old.halfband[j-1], pending_c1[j-1]});
    end
    rrc_window = rrc_window_t'({line_old.rrc, rrc_sample});
  end

  always_comb begin
    line_new = line_old;
    for (int j = 1; j <= HB_STAGES; j++) begin
      if (stage_input[j]) begin
        line_new.halfband[j-1] = hb_line_t'({line_old.halfband[j-1][HB_LINE-2:0], pending_c1[j-1]});
      end
    end
    if (rrc_input) begin
      line_new.rrc = rrc_line_t'({line_old.rrc[RRC_LINE-2:0], rrc_sample});
    end
  end

  always_comb begin
    ctx_next = ctx_c1;
    ctx_next.state = wide_last ? CTX_DONE : CTX_RUNNING;
    ctx_next.phase = ctx_c1.phase + ctx_c1.offset;
    ctx_next.parity = ctx_c1.parity ^ stage_input;
    ctx_next.pending_valid = {stage_output, 1'b1};
    if (rrc_input) begin
      ctx_next.wide_index = ctx_c1.wide_index + 1'b1;
    end
    if (rrc_input && !ctx_c1.ending) begin
      ctx_next.wait_count = ctx_c1.wait_count - 1'b1;
    end
    if (rrc_input && ctx_c1.ending) begin
      ctx_next.tail_count = ctx_c1.tail_count - 1'b1;
    end
    if (last) begin
      ctx_next.ending = 1'b1;
      ctx_next.tail_count = TailStart;
    end
    if (emit) begin
      ctx_next.wait_count = wrap_twice ? WaitTwo : WaitOne;
      ctx_next.frac = wrap_twice ? ctx_c1.frac - FracWrapTwice : ctx_c1.frac + FracWrapOnce;
      ctx_next.index = ctx_c1.index + 1'b1;
      ctx_next.remaining = ctx_c1.remaining - $signed(REMAIN_W'(125) << stage_count);
    end
  end

  // CONTEXT REGISTERS
  // Release wins over arming, and arming over the frame update of the same slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS_PER_PIPE; s++) begin
        if (release_hit && (release_slot == s[SLOT_W-1:0])) begin
          ctx_q[s].state <= CTX_IDLE;
        end else if (arm_valid_a4 && (arm_slot_a4 == s[SLOT_W-1:0])) begin
          ctx_q[s] <= arm_ctx;
        end else if (process_c1 && (slot_c1 == s[SLOT_W-1:0]) && (ctx_q[s].state != CTX_IDLE)) begin
          ctx_q[s] <= ctx_next;
        end
      end
    end
  end

  // CONTEXT READ
  // The slot read from the frame buffer has its context copied into a register of its own,
  // so the update starts at a flop instead of behind the slot select. The copy takes what
  // the context registers take on the same edge, by the same priorities.
  ctx_t ctx_read;

  always_comb begin
    ctx_read = ctx_q[buffer_pipe_read_slot];
    if (release_hit && (release_slot == buffer_pipe_read_slot)) begin
      ctx_read.state = CTX_IDLE;
    end else if (arm_valid_a4 && (arm_slot_a4 == buffer_pipe_read_slot)) begin
      ctx_read = arm_ctx;
    end else if (process_c1 && (slot_c1 == buffer_pipe_read_slot) && (ctx_read.state != CTX_IDLE)) begin
      ctx_read = ctx_next;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pipe_read_valid) begin
      ctx_c1_q <= ctx_read;
    end
  end

  // APERTURE FLAGS
  // Keys compare tick bits 24:1 of the next cycle, so a flag is high in every cycle that holds
  // a tick from open to close - 1.
  logic [KEY_W-1:0] next_key;

  assign next_key = plan_all_tick[KEY_W:1] + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aperture_q  <= '0;
      open_key_q  <= '0;
      close_key_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS_PER_PIPE; s++) begin
        if (release_hit && (release_slot == s[SLOT_W-1:0])) begin
          aperture_q[s] <= 1'b0;
        end else if (arm_valid_a4 && (arm_slot_a4 == s[SLOT_W-1:0])) begin
          aperture_q[s]  <= 1'b0;
          open_key_q[s]  <= arm_open_key_a4;
          close_key_q[s] <= arm_close_key_a4;
        end else if (ctx_q[s].state != CTX_IDLE) begin
          if (close_key_q[s] == next_key) begin
            aperture_q[s] <= 1'b0;
          end else if (open_key_q[s] == next_key) begin
            aperture_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  assign pipe_front_active = |aperture_q;

  // ARITHMETIC
  logic nco_valid;
  logic [SLOT_W-1:0] nco_slot;
  jh_bin_cplx_t nco_sample;
  logic [HB_STAGES:1] halfband_valid;
  logic [HB_STAGES:1][SLOT_W-1:0] halfband_slot;
  jh_bin_cplx_t [HB_STAGES:1] halfband_sample;
  logic rrc_valid;
  out_tag_t rrc_tag;
  jh_sel_cplx_t rrc_out;
  out_tag_t emit_tag;

  jh_select_nco u_nco (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_nco_valid    (process_c1),
      .ctl_nco_slot     (slot_c1),
      .ctl_nco_phase    (ctx_c1.phase[OFFSET_W-1-:NCO_INDEX_W+1]),
      .buffer_nco_sample(buffer_pipe_sample),
      .nco_pipe_valid   (nco_valid),
      .nco_pipe_slot    (nco_slot),
      .nco_pipe_sample  (nco_sample)
  );

  for (genvar j = 1; j <= HB_STAGES; j++) begin : g_halfband
    jh_select_halfband u_halfband (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ctl_halfband_valid  (process_c1 && stage_output[j]),
        .ctl_halfband_slot   (slot_c1),
        .ctl_halfband_window (halfband_window[j]),
        .halfband_pipe_valid (halfband_valid[j]),
        .halfband_pipe_slot  (halfband_slot[j]),
        .halfband_pipe_sample(halfband_sample[j])
    );
  end

  // PENDING SAMPLES
  // Written four and five cycles after the read, well before the slot comes round again.
  always_ff @(posedge clk) begin
    if (nco_valid) begin
      pending_q[nco_slot][0] <= nco_sample;
    end
    for (int j = 1; j <= HB_STAGES; j++) begin
      if (halfband_valid[j]) begin
        pending_q[halfband_slot[j]][j] <= halfband_sample[j];
      end
    end
  end

  assign emit_tag.slot  = slot_c1;
  assign emit_tag.index = ctx_c1.index;
  assign emit_tag.last  = last;

  jh_select_rrc u_rrc (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_rrc_valid     (emit),
      .ctl_rrc_tag       (emit_tag),
      .ctl_rrc_position   (ctx_c1.frac[FRAC_W-1:2]),
      .ctl_rrc_window    ($bits(rrc_window)'(rrc_window)),
      .rrc_tracker_valid (rrc_valid),
      .rrc_tracker_tag   (rrc_tag),
      .rrc_tracker_sample(rrc_out)
  );

  // WIDEBAND OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_hold_valid <= 1'b0;
    end else begin
      pipe_hold_valid <= wide_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wide_valid) begin
      pipe_hold_sample.ctx   <= {PipeId, slot_c1};
      pipe_hold_sample.index <= SAMPLE_IDX_W'(ctx_c1.wide_index);
      pipe_hold_sample.last  <= wide_last;
      pipe_hold_sample.data  <= rrc_sample;
    end
  end

  jh_select_tracker #(
      .PIPE(PIPE)
  ) u_tracker (
      .clk               (clk),
      .rst_n             (rst_n),
      .rrc_tracker_valid (rrc_valid),
      .rrc_tracker_tag   (rrc_tag),
      .rrc_tracker_sample(rrc_out),
      .tracker_all_valid (pipe_all_valid),
      .tracker_all_sample(pipe_all_sample)
  );

endmodule
