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
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LOOP_GAINS = 18'h00180;  // row r at 0x180 + 4 r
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
  localparam int RW_LOOP_MISC = 16;
  localparam int RW_LOOP_GAINS = 17;  // row r at RW_LOOP_GAINS + r
  localparam int LOOP_GAIN_ROWS = LOOP_GAIN_MODS * LOOP_CLASSES;
  localparam int RW_REFRESH_PERIOD = RW_LOOP_GAINS + LOOP_GAIN_ROWS;
  localparam int RW_TBG_START_LO = RW_REFRESH_PERIOD + 1;
  localparam int RW_TBG_START_HI = RW_REFRESH_PERIOD + 2;
  localparam int RW_TBG_FORMAT = RW_REFRESH_PERIOD + 3;
  localparam int RW_TBG_OFFSET = RW_REFRESH_PERIOD + 4;
  localparam int RW_TBG_LEVEL = RW_REFRESH_PERIOD + 5;
  localparam int RW_TBG_PATTERN = RW_REFRESH_PERIOD + 6;
  localparam int RW_TBG_FLIP = RW_REFRESH_PERIOD + 7;
  localparam int NUM_RW = RW_REFRESH_PERIOD + 8;

  // Registers whose fields live in an operational copy: CTRL for AGC_ENABLE, then GUARD to
  // the last LOOP_GAINS row. The time offset is one more refresh item after the registers.
  localparam int ITEM_W = 6;
  localparam logic [ITEM_W-1:0] ITEM_FIRST = ITEM_W'(RW_CTRL);
  localparam logic [ITEM_W-1:0] ITEM_LAST_REG = ITEM_W'(RW_REFRESH_PERIOD - 1);
  localparam logic [ITEM_W-1:0] ITEM_TIME = ITEM_W'(NUM_RW);

  function automatic logic [NUM_RW-1:0] rw_is_cfg_table();
    logic [NUM_RW-1:0] is_cfg;
    is_cfg = '0;
    is_cfg[RW_CTRL] = 1'b1;
    for (int r = RW_GUARD; r < RW_REFRESH_PERIOD; r++) begin
      is_cfg[r] = 1'b1;
    end
    return is_cfg;
  endfunction

  localparam logic [NUM_RW-1:0] RW_IS_CFG = rw_is_cfg_table();

  function automatic logic [NUM_RW-1:0][AXIL_ADDR_W-1:0] rw_addr_table();
    logic [NUM_RW-1:0][AXIL_ADDR_W-1:0] addr;
    addr[RW_CTRL]          = ADDR_CTRL;
    addr[RW_IRQ_ENABLE]    = ADDR_IRQ_ENABLE;
    addr[RW_GUARD]         = 18'h00030;
    addr[RW_GAIN_MANUAL]   = 18'h00040;
    addr[RW_GAIN_LIMITS]   = 18'h00044;
    addr[RW_GAIN_REF]      = 18'h00048;
    addr[RW_AMP_LATENCY]   = 18'h0004C;
    addr[RW_FRONT_FILTER]  = 18'h00050;
    addr[RW_ATTACK]        = 18'h00054;
    addr[RW_AGC_STEPS]     = 18'h00058;
    addr[RW_AGC_TIMES]     = 18'h0005C;
    addr[RW_AGC_TARGET]    = 18'h00060;
    addr[RW_PREAMBLE_LO]   = 18'h00080;
    addr[RW_PREAMBLE_HI]   = 18'h00084;
    addr[RW_SOB_THRESHOLD] = 18'h00088;
    addr[RW_SOB_SEARCH]    = 18'h0008C;
    addr[RW_LOOP_MISC]     = 18'h000B0;
    for (int r = 0; r < LOOP_GAIN_ROWS; r++) begin
      addr[RW_LOOP_GAINS+r] = ADDR_LOOP_GAINS + AXIL_ADDR_W'(unsigned'(4 * r));
    end
    addr[RW_REFRESH_PERIOD] = 18'h00100;
    addr[RW_TBG_START_LO]   = 18'h00148;
    addr[RW_TBG_START_HI]   = 18'h0014C;
    addr[RW_TBG_FORMAT]     = 18'h00150;
    addr[RW_TBG_OFFSET]     = 18'h00154;
    addr[RW_TBG_LEVEL]      = 18'h00158;
    addr[RW_TBG_PATTERN]    = 18'h0015C;
    addr[RW_TBG_FLIP]       = 18'h00168;
    return addr;
  endfunction

  function automatic logic [NUM_RW-1:0][DATA_W-1:0] rw_reset_table();
    logic [NUM_RW-1:0][DATA_W-1:0] value;
    value[RW_CTRL]          = 32'h0000_0000;
    value[RW_IRQ_ENABLE]    = 32'h0000_0000;
    value[RW_GUARD]         = 32'h0000_0040;
    value[RW_GAIN_MANUAL]   = 32'h0000_0200;
    value[RW_GAIN_LIMITS]   = 32'h03FF_0000;
    value[RW_GAIN_REF]      = 32'h0000_0200;
    value[RW_AMP_LATENCY]   = 32'h0000_0004;
    value[RW_FRONT_FILTER]  = 32'h0000_0614;
    value[RW_ATTACK]        = 32'h0004_0060;
    value[RW_AGC_STEPS]     = 32'h0000_0160;
    value[RW_AGC_TIMES]     = 32'h1000_0400;
    value[RW_AGC_TARGET]    = 32'h0000_0140;
    value[RW_PREAMBLE_LO]   = PREAMBLE_DEFAULT[31:0];
    value[RW_PREAMBLE_HI]   = PREAMBLE_DEFAULT[63:32];
    value[RW_SOB_THRESHOLD] = 32'h2000_1800;
    value[RW_SOB_SEARCH]    = 32'h0000_0008;
    value[RW_LOOP_MISC]     = 32'h0006_0106;
    for (int m = 0; m < LOOP_GAIN_MODS; m++) begin
      for (int c = 0; c < LOOP_CLASSES; c++) begin
        value[RW_LOOP_GAINS+LOOP_CLASSES*m+c] = LOOP_GAINS_RESET[m][c] & 32'h1F1F_1F1F;
      end
    end
    value[RW_REFRESH_PERIOD] = 32'h0001_0000;
    value[RW_TBG_START_LO]   = 32'h0000_0000;
    value[RW_TBG_START_HI]   = 32'h0000_0000;
    value[RW_TBG_FORMAT]     = 32'h0003_0080;
    value[RW_TBG_OFFSET]     = 32'h0000_0000;
    value[RW_TBG_LEVEL]      = 32'h0000_0200;
    value[RW_TBG_PATTERN]    = 32'h0000_0000;
    value[RW_TBG_FLIP]       = 32'h0000_0000;
    return value;
  endfunction

  function automatic logic [NUM_RW-1:0][DATA_W-1:0] rw_mask_table();
    logic [NUM_RW-1:0][DATA_W-1:0] mask;
    mask[RW_CTRL]          = 32'h0000_0003;
    mask[RW_IRQ_ENABLE]    = 32'h0000_003F;
    mask[RW_GUARD]         = 32'h0000_3FFF;
    mask[RW_GAIN_MANUAL]   = 32'h0000_03FF;
    mask[RW_GAIN_LIMITS]   = 32'h03FF_03FF;
    mask[RW_GAIN_REF]      = 32'h0000_03FF;
    mask[RW_AMP_LATENCY]   = 32'h0000_003F;
    mask[RW_FRONT_FILTER]  = 32'h0000_1F1F;
    mask[RW_ATTACK]        = 32'h00FF_FFFF;
    mask[RW_AGC_STEPS]     = 32'h0000_0FFF;
    mask[RW_AGC_TIMES]     = 32'hFFFF_FFFF;
    mask[RW_AGC_TARGET]    = 32'h0000_FFFF;
    mask[RW_PREAMBLE_LO]   = 32'hFFFF_FFFF;
    mask[RW_PREAMBLE_HI]   = 32'hFFFF_FFFF;
    mask[RW_SOB_THRESHOLD] = 32'hFFFF_FFFF;
    mask[RW_SOB_SEARCH]    = 32'h0000_00FF;
    mask[RW_LOOP_MISC]     = 32'h001F_011F;
    for (int r = 0; r < LOOP_GAIN_ROWS; r++) begin
      mask[RW_LOOP_GAINS+r] = 32'h1F1F_1F1F;
    end
    mask[RW_REFRESH_PERIOD] = 32'h00FF_FFFF;
    mask[RW_TBG_START_LO]   = 32'hFFFF_FFFF;
    mask[RW_TBG_START_HI]   = 32'h0000_FFFF;
    mask[RW_TBG_FORMAT]     = 32'h9F33_1FFF;
    mask[RW_TBG_OFFSET]     = 32'hFFFF_FFFF;
    mask[RW_TBG_LEVEL]      = 32'h0000_FFFF;
    mask[RW_TBG_PATTERN]    = 32'hFFFF_FFFF;
    mask[RW_TBG_FLIP]       = 32'hFFFF_FFFF;
    return mask;
  endfunction

  localparam logic [NUM_RW-1:0][AXIL_ADDR_W-1:0] RW_ADDR = rw_addr_table();
  localparam logic [NUM_RW-1:0][DATA_W-1:0] RW_RESET = rw_reset_table();
  localparam logic [NUM_RW-1:0][DATA_W-1:0] RW_MASK = rw_mask_table();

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
    for (int m = 0; m < LOOP_GAIN_MODS; m++) begin
      for (int c = 0; c < LOOP_CLASSES; c++) begin
        cfg.loops.gains[m][c].carrier_kp = words[RW_LOOP_GAINS+LOOP_CLASSES*m+c][4:0];
        cfg.loops.gains[m][c].carrier_ki = words[RW_LOOP_GAINS+LOOP_CLASSES*m+c][12:8];
        cfg.loops.gains[m][c].timing_kp  = words[RW_LOOP_GAINS+LOOP_CLASSES*m+c][20:16];
        cfg.loops.gains[m][c].timing_ki  = words[RW_LOOP_GAINS+LOOP_CLASSES*m+c][28:24];
      end
    end
    cfg.loops.quad_shift  = words[RW_LOOP_MISC][4:0];
    cfg.loops.quad_enable = words[RW_LOOP_MISC][8];
    cfg.loops.gain_shift  = words[RW_LOOP_MISC][20:16];
    cfg.plan.guard        = words[RW_GUARD][GUARD_W-1:0];
    cfg.plan.time_offset  = time_offset;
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
    for (int m = 0; m < LOOP_GAIN_MODS; m++) begin
      for (int c = 0; c < LOOP_CLASSES; c++) begin
        words[RW_LOOP_GAINS+LOOP_CLASSES*m+c] = {
          3'd0,
          cfg.loops.gains[m][c].timing_ki,
          3'd0,
          cfg.loops.gains[m][c].timing_kp,
          3'd0,
          cfg.loops.gains[m][c].carrier_ki,
          3'd0,
          cfg.loops.gains[m][c].carrier_kp
        };
      end
    end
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
