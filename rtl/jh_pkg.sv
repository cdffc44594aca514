// Widths, records and commands shared by every unit of the block.
package jh_pkg;

  // CLOCK AND TIME
  localparam int TICK_W = 48;  // free-running tick timebase
  localparam int PLAN_TICK_W = 32;  // plan tick, relative to the frame start
  localparam int TICKS_PER_CYCLE = 2;
  localparam int FRAME_LEAD = 16384;  // ticks from frame strobe to frame start
  localparam int ARM_MIN_LEAD = 64;  // ticks an entry needs between examination and open

  // ARM LOOKAHEAD
  // A(r) = 16 H(r) + 2 ARM_MARGIN ticks, H(r) being the bin frames of filter history that select
  // starts a context with before the frame of its open tick.
  localparam int ARM_LEAD_2M = 2688;  // A(0) in ticks
  localparam int ARM_LEAD_4M = 1216;  // A(1)
  localparam int ARM_LEAD_8M = 512;  // A(2)
  localparam int ARM_LEAD_16M = 176;  // A(3)
  localparam int ARM_LEAD_MAX = ARM_LEAD_2M;  // A_max, the walk's lookahead
  localparam int ARM_LEAD_W = 12;
  localparam logic [3:0][ARM_LEAD_W-1:0] ARM_LEAD_RATE = {
    12'(ARM_LEAD_16M), 12'(ARM_LEAD_8M), 12'(ARM_LEAD_4M), 12'(ARM_LEAD_2M)
  };
  localparam int ARM_QUEUE = 64;  // entries per rate
  localparam int ARM_MARGIN = 64;  // cycles an entry of a plan within capacity may wait past its arm cycle
  localparam int REPORT_LATENCY = 4096;  // L in cycles, aperture close to record due
  // Cycles after the datapath reset ends in which the arm stage aborts every entry it takes,
  // because select would not yet have the entry's start frame.
  localparam int RESTART_CYCLES = 344;
  localparam int GUARD_W = 14;  // guard G in ticks
  localparam int FRAME_NUM_W = 16;

  // CONTEXTS
  localparam int NUM_CTX = 64;
  localparam int CTX_W = 6;
  localparam int NUM_LANES = 4;
  localparam int NUM_PIPES = 8;  // two per lane
  localparam int PIPE_W = 3;
  localparam int SLOTS_PER_PIPE = 8;
  localparam int SLOT_W = 3;

  // ADC, FRONT AND AMPLIFIER
  localparam int ADC_W = 12;
  localparam int FRONT_W = 18;
  localparam int GAIN_W = 10;  // amplifier gain word, 1/16 dB per step

  // CHANNELIZER
  localparam int NUM_BINS = 32;
  localparam int BIN_IDX_W = 5;
  localparam int BINS_PER_CYCLE = 4;
  localparam int BIN_FRAME_CYCLES = 8;
  localparam int BIN_FRAME_TICKS = 16;
  localparam int BIN_W = 18;
  localparam int BIN_FRAME_W = TICK_W - 4;  // tick[47:4] of the newest input sample

  // CONTEXT DRAIN AND RECORD STORE
  // Drain ticks after the close: DRAIN_BASE[r] + max(0, DRAIN_STEP x search steps - DRAIN_CREDIT[r]).
  localparam int DRAIN_W = 14;
  localparam int DRAIN_STEP = 21;
  localparam logic [3:0][DRAIN_W-1:0] DRAIN_BASE = {14'd1212, 14'd1880, 14'd3216, 14'd5888};
  localparam logic [3:0][DRAIN_W+1-1:0] DRAIN_CREDIT = {
    -15'sd1257, 15'sd1086, 15'sd5772, 15'sd15145
  };
  localparam int RECORD_SLOTS = 512;  // 320 needed, a power of two for the report's lists
  localparam int MOVE_LEAD = 3264;  // cycles before due that a record moves to the queue

  // PLAN
  localparam int PLAN_ENTRIES = 4096;
  localparam int PLAN_IDX_W = 12;
  localparam int PLAN_COUNT_W = 13;
  localparam int LEN_W = 13;
  localparam int LEN_MIN = 128;
  localparam int LEN_MAX = 4096;
  localparam int RATE_W = 2;
  localparam int MOD_W = 2;
  localparam int OFFSET_W = 32;  // bin-rate NCO units, f_bin / 2^32

  // SELECT AND SOB
  localparam int SEL_W = 16;  // select output, full precision
  localparam int SEL_EXP_W = 4;
  localparam int SAMPLE_IDX_W = 16;  // samples since aperture open, two per symbol
  localparam int SEL_FLUSH = 8;  // samples fed past the aperture close
  localparam int PREAMBLE_LEN = 64;
  localparam int SOB_MANT_W = 8;
  localparam int ACQ_SUM_W = 24;  // sums in select output units
  localparam int ENERGY_W = 40;
  localparam int CELL_W = 6;  // coarse frequency cell, -16 to 15, Rs/128 each
  localparam logic [PREAMBLE_LEN-1:0] PREAMBLE_DEFAULT = 64'hF630_3596_6FCB_D51F;

  // HOLD BUFFER
  localparam int HOLD_DEPTH = 512;  // wideband samples per context
  localparam int HOLD_HISTORY = 8;  // samples handed to the loops before the first data symbol
  localparam int MF_HISTORY = 20;  // wideband samples kept ahead of the matched filter's first output
  localparam int HOLD_READ_LATENCY = 2;  // pop to data, cycles
  localparam int LOOP_ISSUE_CYCLES = 10;  // minimum spacing of one context's samples

  // ACQ, LOOPS, DEMAP
  localparam int PHASE_W = 16;  // 2 pi = 2^16
  localparam int FREQ_W = 32;  // cycles per sample at two samples per symbol, times 2^32
  localparam int TAU_W = 9;  // 1/256 symbol
  localparam int ARRIVAL_W = 24;  // 1/256 symbol, relative to T
  localparam int AMP_W = 16;
  localparam int DB_W = 16;  // 1/16 dB
  localparam int UF_MANT_W = 12;
  localparam int UF_EXP_W = 6;
  localparam int SYM_W = 12;
  localparam int SYM_ONE = 512;  // unit RMS symbol after digital gain
  localparam int GAIN_UNITY = 512;  // gain word of a 0 dB amplifier
  localparam int LLR_W = 6;
  localparam int LLR_MAX = 31;  // LLR saturates at plus and minus this, 0.5 nat per step
  localparam int MAX_BITS_PER_SYM = 4;

  // STEPPED LOOP GAINS
  // A burst's stages switch at fixed sixteenths of its data symbols, and its stage 0 shifts come
  // from a table row chosen by modulation and length class, floor(log2(length)).
  localparam int LOOP_GAIN_MODS = 3;  // QPSK, 8PSK, 16QAM
  localparam int LOOP_CLASS_MIN = 7;  // lengths 128 to 255
  localparam int LOOP_CLASSES = 6;  // classes 7 to 12
  localparam int LOOP_CLASS_W = 3;
  localparam int LOOP_STAGE1_SIXTEENTHS = 3;  // stage 1 from data symbol floor(3 Nd / 16)
  localparam int LOOP_STAGE2_SIXTEENTHS = 12;  // stage 2 from data symbol floor(12 Nd / 16)
  localparam int LOOP_SHIFT_W = 5;

  // SOFT-BIT BUFFER AND STREAMS
  localparam int AXIS_W = 128;
  localparam int AXIS_KEEP_W = 16;
  localparam int LLR_PER_BEAT = 16;
  localparam int OUT_WORDS = 65536;
  localparam int OUT_PAGE_WORDS = 64;
  localparam int OUT_PAGES = OUT_WORDS / OUT_PAGE_WORDS;
  localparam int LLR_COUNT_W = 15;  // up to 4096 x 4
  localparam int RECORD_FIFO_DEPTH = 512;
  localparam int OUT_RESERVE_LATENCY = 2;  // arm to reservation result, cycles

  // HOST
  localparam int AXIL_ADDR_W = 18;
  localparam int AXIL_DATA_W = 32;
  localparam int PLAN_WIN_ADDR_W = 14;  // entry index and word
  localparam int PLAN_WIN_LATENCY = 2;
  localparam int REFRESH_PERIOD_W = 24;  // idle cycles between refresh passes

  // TEST BURST GENERATOR
  localparam int TBG_LEVEL_W = 16;

  // ENCODINGS
  typedef enum logic [RATE_W-1:0] {
    RATE_2M  = 2'd0,
    RATE_4M  = 2'd1,
    RATE_8M  = 2'd2,
    RATE_16M = 2'd3
  } jh_rate_e;

  typedef enum logic [MOD_W-1:0] {
    MOD_QPSK  = 2'd0,
    MOD_8PSK  = 2'd1,
    MOD_16QAM = 2'd2,
    MOD_RSVD  = 2'd3
  } jh_mod_e;

  // LLRs per symbol, zero for the reserved code
  function automatic logic [2:0] bits_per_symbol(jh_mod_e modulation);
    case (modulation)
      MOD_QPSK: return 3'd2;
      MOD_8PSK: return 3'd3;
      MOD_16QAM: return 3'd4;
      MOD_RSVD: return 3'd0;
      default: return 3'd0;
    endcase
  endfunction

  // Length class of a legal length, floor(log2(length)) - 7
  function automatic logic [LOOP_CLASS_W-1:0] length_class(logic [LEN_W-1:0] length);
    for (int b = LEN_W - 1; b >= LOOP_CLASS_MIN; b--) begin
      if (length[b]) return LOOP_CLASS_W'(unsigned'(b - LOOP_CLASS_MIN));
    end
    return '0;
  endfunction

  typedef enum logic [3:0] {
    STATUS_DETECTED    = 4'd0,
    STATUS_MISSED      = 4'd1,
    STATUS_INVALID     = 4'd2,
    STATUS_LATE        = 4'd3,
    STATUS_NO_CONTEXT  = 4'd4,
    STATUS_FRAME_ENDED = 4'd5,
    STATUS_ABORTED     = 4'd6
  } jh_status_e;

  // SAMPLES
  typedef struct packed {
    logic signed [ADC_W-1:0] im;
    logic signed [ADC_W-1:0] re;
  } jh_adc_cplx_t;

  typedef struct packed {
    jh_adc_cplx_t s1;  // later sample
    jh_adc_cplx_t s0;  // earlier sample
  } jh_adc_pair_t;

  typedef struct packed {
    logic signed [FRONT_W-1:0] im;
    logic signed [FRONT_W-1:0] re;
  } jh_front_cplx_t;

  typedef struct packed {
    logic [TICK_W-1:0] tick;  // tick of s0
    jh_front_cplx_t s1;
    jh_front_cplx_t s0;
  } jh_front_pair_t;

  typedef struct packed {
    logic signed [BIN_W-1:0] im;
    logic signed [BIN_W-1:0] re;
  } jh_bin_cplx_t;

  typedef struct packed {
    logic [BIN_FRAME_W-1:0] frame;
    logic [BIN_IDX_W-1:0] bin;
    jh_bin_cplx_t data;
  } jh_bin_sample_t;

  typedef struct packed {
    logic signed [SEL_W-1:0] im;
    logic signed [SEL_W-1:0] re;
  } jh_sel_cplx_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SAMPLE_IDX_W-1:0] index;
    logic last;  // final sample of the context feed
    logic [SEL_EXP_W-1:0] exponent;
    jh_sel_cplx_t data;
  } jh_sel_sample_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SAMPLE_IDX_W-1:0] index;  // wideband samples since the aperture open
    logic last;  // final sample of the wideband feed
    jh_bin_cplx_t data;
  } jh_wide_sample_t;

  typedef struct packed {
    logic signed [ACQ_SUM_W-1:0] im;
    logic signed [ACQ_SUM_W-1:0] re;
  } jh_sum_cplx_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] im;
    logic signed [SYM_W-1:0] re;
  } jh_sym_cplx_t;

  typedef struct packed {
    logic signed [UF_EXP_W-1:0] exponent;
    logic [UF_MANT_W-1:0] mant;  // 1.11, value = mant x 2^(exponent - 11)
  } jh_ufloat_t;

  // PLAN ENTRY AND CONTEXT COMMANDS
  typedef struct packed {
    logic [PLAN_TICK_W-1:0] tick;
    logic signed [OFFSET_W-1:0] offset;
    logic [BIN_IDX_W-1:0] bin;
    jh_rate_e rate;
    jh_mod_e modulation;
    logic [LEN_W-1:0] length;  // symbols, preamble included
  } jh_entry_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    jh_entry_t entry;
    logic [TICK_W-1:0] sched_tick;  // T on the free timebase
    logic [TICK_W-1:0] open_tick;
    logic [TICK_W-1:0] close_tick;
    logic [GUARD_W-1:0] guard;
  } jh_arm_t;

  // SOB OUTCOME AND ACQUISITION SUMS
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic detected;  // zero for a miss
    logic [SAMPLE_IDX_W-1:0] start_index;  // on-time sample of preamble symbol 0
  } jh_outcome_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SAMPLE_IDX_W-1:0] start_index;
    logic signed [CELL_W-1:0] freq_cell;
    jh_sum_cplx_t [7:0] seg_on;
    jh_sum_cplx_t [7:0] seg_mid;
    logic [ENERGY_W-1:0] energy;  // window energy, select units squared
    logic [DB_W-1:0] metric;  // winning normalized metric, 1.15
  } jh_sob_acq_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SAMPLE_IDX_W-1:0] start_index;
    logic signed [TAU_W-1:0] tau;  // preamble symbol 0 at start_index + tau / 128 samples
    logic [PHASE_W-1:0] phase;
    logic signed [FREQ_W-1:0] freq;
    logic [AMP_W-1:0] amplitude;  // select units
    jh_ufloat_t gain;  // SYM_ONE / amplitude
    jh_ufloat_t noise;  // noise variance over unit symbol power
    logic signed [ARRIVAL_W-1:0] arrival;
    logic signed [DB_W-1:0] power;
  } jh_acq_result_t;

  // SYMBOLS, LLRS AND END-OF-BURST MEASUREMENTS
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic first;
    logic last;
    jh_sym_cplx_t data;
  } jh_symbol_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic first;
    logic last;
    logic [2:0] count;  // valid LLRs, from llr[0]
    logic [MAX_BITS_PER_SYM-1:0][LLR_W-1:0] llr;
  } jh_llr_group_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic signed [FREQ_W-1:0] freq_error;  // f_tick / 2^32
  } jh_loop_end_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic signed [DB_W-1:0] esn0;
  } jh_demap_end_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic dropped;
  } jh_reserve_t;

  // RECORD AND DESCRIPTOR BEATS
  typedef struct packed {
    logic [0:0] reserved;
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    logic [CTX_W-1:0] ctx;
    jh_status_e status;
    logic dropped;
    logic signed [ARRIVAL_W-1:0] arrival;
    logic signed [FREQ_W-1:0] freq_error;
    logic signed [DB_W-1:0] power;
    logic signed [DB_W-1:0] esn0;
  } jh_record_t;

  typedef struct packed {
    logic [23:0] reserved;
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    logic [CTX_W-1:0] ctx;
    logic [BIN_IDX_W-1:0] bin;
    jh_rate_e rate;
    jh_mod_e modulation;
    logic [LEN_W-1:0] length;
    logic [LLR_COUNT_W-1:0] llr_count;
    logic dropped;
    logic [PLAN_TICK_W-1:0] tick;
  } jh_descriptor_t;

  // CONFIGURATION
  typedef struct packed {
    logic agc_enable;
    logic [GAIN_W-1:0] gain_manual;
    logic [GAIN_W-1:0] gain_min;
    logic [GAIN_W-1:0] gain_max;
    logic [GAIN_W-1:0] gain_ref;  // gain word at which compensation is unity
    logic [5:0] amp_latency;  // cycles from gain word to amplifier
    logic [4:0] dc_shift;  // leak of the DC integrator, 2^-shift per sample
    logic [4:0] window_log2;  // power window, 2^n cycles
    logic [15:0] attack_power;  // window power threshold, dBFS x 16 below full scale
    logic [7:0] attack_clips;
    logic [7:0] attack_step;  // gain codes per attack
    logic [3:0] decay_step;  // gain codes per decay interval
    logic [15:0] decay_interval;  // cycles
    logic [15:0] hold_cycles;  // no decay for this long after an attack
    logic [15:0] target_power;  // decay stops above this, same units as attack_power
  } jh_cfg_front_t;

  typedef struct packed {
    logic [PREAMBLE_LEN-1:0] preamble;
    logic [15:0] threshold_low;  // normalized metric, 1.15
    logic [15:0] threshold_high;
    logic [7:0] search_steps;  // max-search length, half-symbol steps
  } jh_cfg_sob_t;

  // Stage s of a burst shifts by carrier_kp + s, carrier_ki + 2 s, timing_kp + s and
  // timing_ki + s, each saturating at 31.
  typedef struct packed {
    logic [LOOP_SHIFT_W-1:0] timing_ki;
    logic [LOOP_SHIFT_W-1:0] timing_kp;
    logic [LOOP_SHIFT_W-1:0] carrier_ki;
    logic [LOOP_SHIFT_W-1:0] carrier_kp;
  } jh_loop_gains_t;

  typedef struct packed {
    jh_loop_gains_t [LOOP_GAIN_MODS-1:0][LOOP_CLASSES-1:0] gains;  // stage 0, [modulation][class - 7]
    logic [4:0] quad_shift;  // quadricorrelator gain in stage 0
    logic quad_enable;
    logic [4:0] gain_shift;  // digital gain loop
  } jh_cfg_loops_t;

  typedef struct packed {
    logic [GUARD_W-1:0] guard;
    logic [TICK_W-1:0] time_offset;  // host time minus free timebase
  } jh_cfg_plan_t;

  typedef struct packed {
    jh_cfg_front_t front;
    jh_cfg_sob_t sob;
    jh_cfg_loops_t loops;
    jh_cfg_plan_t plan;
    logic datapath_reset;
  } jh_cfg_t;

  // Reset values of the operational copies, as in the register table.
  localparam jh_cfg_front_t CFG_FRONT_RESET = '{
      agc_enable: 1'b0,
      gain_manual: 10'd512,
      gain_min: 10'd0,
      gain_max: 10'd1023,
      gain_ref: 10'd512,
      amp_latency: 6'd4,
      dc_shift: 5'd20,
      window_log2: 5'd6,
      attack_power: 16'h0060,
      attack_clips: 8'd4,
      attack_step: 8'h60,
      decay_step: 4'd1,
      decay_interval: 16'h0400,
      hold_cycles: 16'h1000,
      target_power: 16'd320
  };

  localparam jh_cfg_sob_t CFG_SOB_RESET = '{
      preamble: PREAMBLE_DEFAULT,
      threshold_low: 16'h1800,
      threshold_high: 16'h2000,
      search_steps: 8'd8
  };

  // Reset rows of the gain table, LOOP_GAINS words as in the register table. Rows of the modulation, highest first, and within each the length classes from 12 down to 7.
  localparam logic [LOOP_GAIN_MODS-1:0][LOOP_CLASSES-1:0][31:0] LOOP_GAINS_RESET = '{
      '{32'h1308_0A03, 32'h1207_0A03, 32'h140C_0B04, 32'h1308_0A04, 32'h160B_0903, 32'h1107_0A04},
      '{32'h1307_0C04, 32'h1108_0B04, 32'h1109_0C04, 32'h160C_0A04, 32'h1207_0A05, 32'h1107_0A04},
      '{32'h150C_1007, 32'h160B_0E06, 32'h1208_0D06, 32'h1209_0B05, 32'h1207_0A04, 32'h1107_0904}
  };

  // The reserved bits of a LOOP_GAINS word carry nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic jh_loop_gains_t loop_gains_of_word(logic [31:0] word);
    return '{
        timing_ki: word[28:24],
        timing_kp: word[20:16],
        carrier_ki: word[12:8],
        carrier_kp: word[4:0]
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic jh_cfg_loops_t cfg_loops_reset();
    jh_cfg_loops_t cfg;
    for (int m = 0; m < LOOP_GAIN_MODS; m++) begin
      for (int c = 0; c < LOOP_CLASSES; c++) begin
        cfg.gains[m][c] = loop_gains_of_word(LOOP_GAINS_RESET[m][c]);
      end
    end
    cfg.quad_shift = 5'd6;
    cfg.quad_enable = 1'b1;
    cfg.gain_shift = 5'd6;
    return cfg;
  endfunction

  localparam jh_cfg_loops_t CFG_LOOPS_RESET = cfg_loops_reset();

  localparam jh_cfg_plan_t CFG_PLAN_RESET = '{guard: GUARD_W'(64), time_offset: '0};

  // PLAN TO REPORT
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    logic [PLAN_IDX_W-1:0] last_index;  // end of a frame-ended range, equal to index otherwise
    logic has_ctx;
    logic [CTX_W-1:0] ctx;
    jh_status_e status;  // rejects carry their code, armed entries STATUS_DETECTED
    logic [TICK_W-1:0] due_tick;
  } jh_sched_t;

  // HOST TO PLAN WINDOW
  typedef struct packed {
    logic commit;  // wdata holds the entry count
    logic write;
    logic [PLAN_WIN_ADDR_W-1:0] addr;  // entry x 4 + word
    logic [AXIL_DATA_W-1:0] wdata;
  } jh_plan_win_req_t;

  typedef struct packed {
    logic error;  // SLVERR
    logic [AXIL_DATA_W-1:0] rdata;
  } jh_plan_win_rsp_t;

  // STATUS TO HOST
  typedef struct packed {
    logic [GAIN_W-1:0] gain;
    logic [15:0] window_power;  // same units as attack_power
    logic [15:0] clip_count;
    logic [15:0] attack_count;
  } jh_front_status_t;

  typedef struct packed {
    logic [1:0] bank_valid;
    logic active_bank;
    logic commit_pending;
    logic draining;  // a frame's walk goes on after a later strobe
    logic strobe_early;  // sticky
    logic [FRAME_NUM_W-1:0] frame;
    logic [TICK_W-1:0] time_now;  // host time
    logic [TICK_W-1:0] strobe_time;  // host time of the last accepted strobe
    logic [NUM_CTX-1:0] ctx_busy;
  } jh_plan_status_t;

  typedef struct packed {
    logic overflow;  // sticky
    logic [15:0] lost_records;
    logic [31:0] records_sent;
  } jh_report_status_t;

  // TEST BURST GENERATOR
  typedef struct packed {
    logic [TICK_W-1:0] start_tick;  // centre of preamble symbol 0, free timebase
    logic [LEN_W-1:0] length;
    jh_rate_e rate;
    jh_mod_e modulation;
    logic [BIN_IDX_W-1:0] bin;
    logic signed [OFFSET_W-1:0] offset;
    logic [TBG_LEVEL_W-1:0] level;
    logic fixed;  // payload from pattern, else PRBS
    logic [31:0] pattern;
    logic [31:0] flip;  // payload bits inverted on the way out
    logic [PREAMBLE_LEN-1:0] preamble;
  } jh_tbg_burst_t;

  typedef struct packed {
    logic armed;
    logic sending;
    logic sent;
    logic stopped;
    logic checking;
    logic checked;
    logic no_context;  // checked with no context armed for the burst
    logic [CTX_W-1:0] check_ctx;
    logic [31:0] bits;
    logic [31:0] errors;
  } jh_tbg_status_t;

  typedef struct packed {
    logic [15:0] free_pages;
    logic [31:0] packets_sent;
    logic [31:0] bursts_dropped;
  } jh_out_status_t;

endpackage
