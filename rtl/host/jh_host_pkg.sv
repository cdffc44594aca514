// Register map of the host port and the fields of the configuration registers.
package jh_host_pkg;
  import jh_pkg::*;

  localparam int DATA_W = AXIL_DATA_W;
  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int IRQ_W = 6;

  // REGISTER MAP
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 18'h00000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTRL = 18'h00004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 18'h00008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_STATUS = 18'h00010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_ENABLE = 18'h00014;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_FRAME = 18'h00018;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TIME_LO = 18'h00020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TIME_HI = 18'h00024;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STROBE_TIME_LO = 18'h00028;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STROBE_TIME_HI = 18'h0002C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PLAN_COMMIT = 18'h00034;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_FRONT_GAIN = 18'h00064;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_FRONT_POWER = 18'h00068;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_FRONT_EVENTS = 18'h0006C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REC_SENT = 18'h000C0;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REC_LOST = 18'h000C4;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_OUT_PACKETS = 18'h000C8;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_OUT_DROPPED = 18'h000CC;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_OUT_FREE_PAGES = 18'h000D0;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTX_BUSY_LO = 18'h000E0;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTX_BUSY_HI = 18'h000E4;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REFRESH_FIXES = 18'h00104;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REFRESH_PASSES = 18'h00108;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REFRESH_LAST = 18'h0010C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBG_CTRL = 18'h00140;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBG_STATUS = 18'h00144;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBG_BITS = 18'h00160;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TBG_ERRORS = 18'h00164;
  localparam logic [DATA_W-1:0] BLOCK_ID = 32'h4A48_0001;

  // Plain read-write registers, with their reset values and writable fields.
  localparam int RW_CTRL = 0;
  localparam int RW_IRQ_ENABLE = 1;
  localparam int RW_GUARD = 2;
  localparam int RW_GAIN_MANUAL = 3;
  localparam int RW_GAIN_LIMITS = 4;
  localparam int RW_GAIN_REF = 5;
  localparam int RW_AMP_LATENCY = 6;
  localparam int RW_FRONT_FILTER = 7;
  localparam int RW_ATTACK = 8;
  localparam int RW_AGC_STEPS = 9;
  localparam int RW_AGC_TIMES = 10;
  localparam int RW_AGC_TARGET = 11;
  localparam int RW_PREAMBLE_LO = 12;
  localparam int RW_PREAMBLE_HI = 13;
  localparam int RW_SOB_THRESHOLD = 14;
  localparam int RW_SOB_SEARCH = 15;
  localparam int RW_LOOP_STAGE0 = 16;
  localparam int RW_LOOP_STAGE_SYMBOLS = 19;
  localparam int RW_LOOP_MISC = 20;
  localparam int RW_REFRESH_PERIOD = 21;
  localparam int RW_TBG_START_LO = 22;
  localparam int RW_TBG_START_HI = 23;
  localparam int RW_TBG_FORMAT = 24;
  localparam int RW_TBG_OFFSET = 25;
  localparam int RW_TBG_LEVEL = 26;
  localparam int RW_TBG_PATTERN = 27;
  localparam int RW_TBG_FLIP = 28;
  localparam int NUM_RW = 29;

  // Registers whose fields live in an operational copy: CTRL for AGC_ENABLE, then GUARD to
  // LOOP_MISC. The time offset is one more refresh item after the registers.
  localparam logic [NUM_RW-1:0] RW_IS_CFG = NUM_RW'(32'h001F_FFFD);
  localparam int ITEM_W = 5;
  localparam logic [ITEM_W-1:0] ITEM_FIRST = ITEM_W'(RW_CTRL);
  localparam logic [ITEM_W-1:0] ITEM_LAST_REG = ITEM_W'(RW_LOOP_MISC);
  localparam logic [ITEM_W-1:0] ITEM_TIME = ITEM_W'(NUM_RW);

  localparam logic [NUM_RW-1:0][AXIL_ADDR_W-1:0] RW_ADDR = {
    18'h00168,
    18'h0015C,
    18'h00158,
    18'h00154,
    18'h00150,
    18'h0014C,
    18'h00148,
    18'h00100,
    18'h000B0,
    18'h000AC,
    18'h000A8,
    18'h000A4,
    18'h000A0,
    18'h0008C,
    18'h00088,
    18'h00084,
    18'h00080,
    18'h00060,
    18'h0005C,
    18'h00058,
    18'h00054,
    18'h00050,
    18'h0004C,
    18'h00048,
    18'h00044,
    18'h00040,
    18'h00030,
    ADDR_IRQ_ENABLE,
    ADDR_CTRL
  };

  localparam logic [NUM_RW-1:0][DATA_W-1:0] RW_RESET = {
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0200,
    32'h0000_0000,
    32'h0003_0080,
    32'h0000_0000,
    32'h0000_0000,
    32'h0001_0000,
    32'h0006_0106,
    32'h0080_0020,
    32'h1309_0D06,
    32'h1208_0B05,
    32'h1107_0904,
    32'h0000_0008,
    32'h2000_1800,
    PREAMBLE_DEFAULT[63:32],
    PREAMBLE_DEFAULT[31:0],
    32'h0000_0140,
    32'h1000_0400,
    32'h0000_0160,
    32'h0004_0060,
    32'h0000_0614,
    32'h0000_0004,
    32'h0000_0200,
    32'h03FF_0000,
    32'h0000_0200,
    32'h0000_0040,
    32'h0000_0000,
    32'h0000_0000
  };

  localparam logic [NUM_RW-1:0][DATA_W-1:0] RW_MASK = {
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'h9F33_1FFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'h00FF_FFFF,
    32'h001F_011F,
    32'h0FFF_0FFF,
    32'h1F1F_1F1F,
    32'h1F1F_1F1F,
    32'h1F1F_1F1F,
    32'h0000_00FF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'h0000_0FFF,
    32'h00FF_FFFF,
    32'h0000_1F1F,
    32'h0000_003F,
    32'h0000_03FF,
    32'h03FF_03FF,
    32'h0000_03FF,
    32'h0000_3FFF,
    32'h0000_003F,
    32'h0000_0003
  };

  // CONFIGURATION FIELDS
  function automatic jh_cfg_t cfg_from_words(input logic [NUM_RW-1:0][DATA_W-1:0] words,
                                             input logic [TICK_W-1:0] time_offset);
    jh_cfg_t cfg;
    cfg                      = '0;
    cfg.datapath_reset       = words[RW_CTRL][0];
    cfg.front.agc_enable     = words[RW_CTRL][1];
    cfg.front.gain_manual    = words[RW_GAIN_MANUAL][GAIN_W-1:0];
    cfg.front.gain_min       = words[RW_GAIN_LIMITS][GAIN_W-1:0];
    cfg.front.gain_max       = words[RW_GAIN_LIMITS][16+:GAIN_W];
    cfg.front.gain_ref       = words[RW_GAIN_REF][GAIN_W-1:0];
    cfg.front.amp_latency    = words[RW_AMP_LATENCY][5:0];
    cfg.front.dc_shift       = words[RW_FRONT_FILTER][4:0];
    cfg.front.window_log2    = words[RW_FRONT_FILTER][12:8];
    cfg.front.attack_power   = words[RW_ATTACK][15:0];
    cfg.front.attack_clips   = words[RW_ATTACK][23:16];
    cfg.front.attack_step    = words[RW_AGC_STEPS][7:0];
    cfg.front.decay_step     = words[RW_AGC_STEPS][11:8];
    cfg.front.decay_interval = words[RW_AGC_TIMES][15:0];
    cfg.front.hold_cycles    = words[RW_AGC_TIMES][31:16];
    cfg.front.target_power   = words[RW_AGC_TARGET][15:0];
    cfg.sob.preamble         = {words[RW_PREAMBLE_HI], words[RW_PREAMBLE_LO]};
    cfg.sob.threshold_low    = words[RW_SOB_THRESHOLD][15:0];
    cfg.sob.threshold_high   = words[RW_SOB_THRESHOLD][31:16];
    cfg.sob.search_steps     = words[RW_SOB_SEARCH][7:0];
    for (int s = 0; s < 3; s++) begin
      cfg.loops.carrier_kp_shift[s] = words[RW_LOOP_STAGE0+s][4:0];
      cfg.loops.carrier_ki_shift[s] = words[RW_LOOP_STAGE0+s][12:8];
      cfg.loops.timing_kp_shift[s]  = words[RW_LOOP_STAGE0+s][20:16];
      cfg.loops.timing_ki_shift[s]  = words[RW_LOOP_STAGE0+s][28:24];
    end
    cfg.loops.stage_symbols[0] = words[RW_LOOP_STAGE_SYMBOLS][11:0];
    cfg.loops.stage_symbols[1] = words[RW_LOOP_STAGE_SYMBOLS][27:16];
    cfg.loops.quad_shift       = words[RW_LOOP_MISC][4:0];
    cfg.loops.quad_enable      = words[RW_LOOP_MISC][8];
    cfg.loops.gain_shift       = words[RW_LOOP_MISC][20:16];
    cfg.plan.guard             = words[RW_GUARD][GUARD_W-1:0];
    cfg.plan.time_offset       = time_offset;
    return cfg;
  endfunction

  // Register words as read back: the fields of a configuration register come from the
  // operational copies, every other bit from the host's own registers.
  function automatic logic [NUM_RW-1:0][DATA_W-1:0] words_from_cfg(
      input jh_cfg_t cfg, input logic [NUM_RW-1:0][DATA_W-1:0] host_words);
    logic [NUM_RW-1:0][DATA_W-1:0] words;
    words = host_words;
    words[RW_CTRL][0] = cfg.datapath_reset;
    words[RW_CTRL][1] = cfg.front.agc_enable;
    words[RW_GUARD] = DATA_W'(cfg.plan.guard);
    words[RW_GAIN_MANUAL] = DATA_W'(cfg.front.gain_manual);
    words[RW_GAIN_LIMITS] = {6'd0, cfg.front.gain_max, 6'd0, cfg.front.gain_min};
    words[RW_GAIN_REF] = DATA_W'(cfg.front.gain_ref);
    words[RW_AMP_LATENCY] = DATA_W'(cfg.front.amp_latency);
    words[RW_FRONT_FILTER] = {19'd0, cfg.front.window_log2, 3'd0, cfg.front.dc_shift};
    words[RW_ATTACK] = {8'd0, cfg.front.attack_clips, cfg.front.attack_power};
    words[RW_AGC_STEPS] = {20'd0, cfg.front.decay_step, cfg.front.attack_step};
    words[RW_AGC_TIMES] = {cfg.front.hold_cycles, cfg.front.decay_interval};
    words[RW_AGC_TARGET] = DATA_W'(cfg.front.target_power);
    words[RW_PREAMBLE_LO] = cfg.sob.preamble[31:0];
    words[RW_PREAMBLE_HI] = cfg.sob.preamble[63:32];
    words[RW_SOB_THRESHOLD] = {cfg.sob.threshold_high, cfg.sob.threshold_low};
    words[RW_SOB_SEARCH] = DATA_W'(cfg.sob.search_steps);
    for (int s = 0; s < 3; s++) begin
      words[RW_LOOP_STAGE0+s] = {
        3'd0,
        cfg.loops.timing_ki_shift[s],
        3'd0,
        cfg.loops.timing_kp_shift[s],
        3'd0,
        cfg.loops.carrier_ki_shift[s],
        3'd0,
        cfg.loops.carrier_kp_shift[s]
      };
    end
    words[RW_LOOP_STAGE_SYMBOLS] = {
      4'd0, cfg.loops.stage_symbols[1], 4'd0, cfg.loops.stage_symbols[0]
    };
    words[RW_LOOP_MISC] = {
      11'd0, cfg.loops.gain_shift, 7'd0, cfg.loops.quad_enable, 3'd0, cfg.loops.quad_shift
    };
    return words;
  endfunction

  // Fields of one refresh item, a register or the time offset.
  function automatic jh_cfg_t item_mask(input logic [ITEM_W-1:0] item);
    logic [NUM_RW-1:0][DATA_W-1:0] words;
    words = '0;
    for (int r = 0; r < NUM_RW; r++) begin
      if (RW_IS_CFG[r] && (item == ITEM_W'(unsigned'(r)))) begin
        words[r] = '1;
      end
    end
    return cfg_from_words(words, (item == ITEM_TIME) ? '1 : '0);
  endfunction

endpackage
