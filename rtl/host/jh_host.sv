// Host registers, plan window and configuration over AXI4-Lite.
// Protection bits and byte offsets carry no meaning in this block, so
// their ports are waived as unused.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module jh_host
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [              2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [              2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     host_irq,

    output logic host_all_dp_reset,

    output logic          host_front_copy_valid,
    output jh_cfg_front_t host_front_copy_mask,
    output jh_cfg_front_t host_front_copy_data,
    output logic          host_sob_copy_valid,
    output jh_cfg_sob_t   host_sob_copy_mask,
    output jh_cfg_sob_t   host_sob_copy_data,
    output logic          host_loops_copy_valid,
    output jh_cfg_loops_t host_loops_copy_mask,
    output jh_cfg_loops_t host_loops_copy_data,
    output logic          host_plan_copy_valid,
    output jh_cfg_plan_t  host_plan_copy_mask,
    output jh_cfg_plan_t  host_plan_copy_data,
    input  jh_cfg_front_t copy_host_front,
    input  jh_cfg_sob_t   copy_host_sob,
    input  jh_cfg_loops_t copy_host_loops,
    input  jh_cfg_plan_t  copy_host_plan,

    input logic [TICK_W-1:0] plan_host_tick,

    output logic           host_tbg_start,
    output logic           host_tbg_clear,
    output logic           host_tbg_abort,
    output jh_tbg_burst_t  host_tbg_burst,
    input  jh_tbg_status_t tbg_host_status,

    output logic             host_plan_win_valid,
    output jh_plan_win_req_t host_plan_win_req,
    input  logic             plan_host_win_valid,
    input  jh_plan_win_rsp_t plan_host_win_rsp,

    input jh_front_status_t  front_host_status,
    input jh_plan_status_t   plan_host_status,
    input jh_report_status_t report_host_status,
    input jh_out_status_t    out_host_status
);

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

  // Writes and reads go through one request slot each. A write is
  // performed in the cycle after both its address and data are held, and
  // a read in the cycle after its address is held, so a read and a write
  // accepted together meet at one edge and the read sees the old value.

  // WRITE CHANNELS
  logic aw_held_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_held_q;
  logic [DATA_W-1:0] w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;

  // READ CHANNELS
  logic ar_held_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic r_valid_q;
  logic [1:0] r_resp_q;
  logic [DATA_W-1:0] r_data_q;

  // PLAN WINDOW TRACKING
  typedef enum logic [1:0] {
    WR_IDLE,
    WR_MERGE_WAIT,  // partial plan-window write, reading the old word
    WR_WIN_WAIT
  } wr_state_e;

  localparam logic [1:0] TAG_READ = 2'd0;
  localparam logic [1:0] TAG_WRITE = 2'd1;
  localparam logic [1:0] TAG_MERGE = 2'd2;

  wr_state_e wr_state_q;
  logic rd_win_wait_q;
  logic [PLAN_WIN_LATENCY-1:0] win_pend_valid_q;
  logic [PLAN_WIN_LATENCY-1:0][1:0] win_pend_tag_q;

  // REGISTER STATE
  logic [NUM_RW-1:0][DATA_W-1:0] rw_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [DATA_W-1:0] time_lo_wr_q;  // value written to TIME_LO
  logic [15:0] time_hi_latch_q;  // host time 47:32 at the last TIME_LO read
  logic [TICK_W-1:0] time_offset_q;

  // EVENT HISTORY
  logic overflow_prev_q;
  logic [15:0] lost_prev_q;
  logic early_prev_q;
  logic [31:0] dropped_prev_q;
  logic [FRAME_NUM_W-1:0] frame_prev_q;

  // AXI HANDSHAKES
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;

  // No channel is ready while the block is in reset.
  assign s_axil_awready = rst_n && !aw_held_q;
  assign s_axil_wready = rst_n && !w_held_q;
  assign s_axil_arready = rst_n && !ar_held_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rresp = r_resp_q;
  assign s_axil_rdata = r_data_q;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire = b_valid_q && s_axil_bready;
  assign r_fire = r_valid_q && s_axil_rready;

  // WRITE DECODE
  logic time_load_q;  // TIME_HI written in the previous cycle
  logic time_apply_q;  // new offset in the golden register, due in the plan's copy
  logic [DATA_W-1:0] w_strb_bits;
  logic [DATA_W-1:0] w_data_masked;
  logic wr_is_win;
  logic wr_is_commit;
  logic wr_is_irq_status;
  logic wr_is_time_lo;
  logic wr_is_time_hi;
  logic wr_is_ro;
  logic wr_is_tbg_ctrl;
  logic tbg_start_refused;
  logic wr_is_rw;
  logic [NUM_RW-1:0] wr_rw_hit;
  logic wr_ready;
  logic wr_do_reg;
  logic wr_do_win;
  logic wr_win_full;
  logic [PLAN_COUNT_W-1:0] commit_count;
  logic commit_too_big;

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      w_strb_bits[8*b+:8] = {8{w_strb_q[b]}};
    end
  end

  assign w_data_masked = w_data_q & w_strb_bits;

  always_comb begin
    for (int r = 0; r < NUM_RW; r++) begin
      wr_rw_hit[r] = aw_addr_q == RW_ADDR[r];
    end
  end

  assign wr_is_win = aw_addr_q[AXIL_ADDR_W-1:AXIL_ADDR_W-2] == 2'b01;
  assign wr_is_commit = aw_addr_q == ADDR_PLAN_COMMIT;
  assign wr_is_irq_status = aw_addr_q == ADDR_IRQ_STATUS;
  assign wr_is_time_lo = aw_addr_q == ADDR_TIME_LO;
  assign wr_is_time_hi = aw_addr_q == ADDR_TIME_HI;
  assign wr_is_rw = |wr_rw_hit;
  assign wr_is_ro = aw_addr_q inside {ADDR_ID, ADDR_STATUS, ADDR_FRAME, ADDR_STROBE_TIME_LO,
                                      ADDR_STROBE_TIME_HI, ADDR_FRONT_GAIN, ADDR_FRONT_POWER,
                                      ADDR_FRONT_EVENTS, ADDR_REC_SENT, ADDR_REC_LOST,
                                      ADDR_OUT_PACKETS, ADDR_OUT_DROPPED, ADDR_OUT_FREE_PAGES,
                                      ADDR_CTX_BUSY_LO, ADDR_CTX_BUSY_HI, ADDR_REFRESH_FIXES,
                                      ADDR_REFRESH_PASSES, ADDR_REFRESH_LAST, ADDR_TBG_STATUS,
                                      ADDR_TBG_BITS, ADDR_TBG_ERRORS};
  assign wr_is_tbg_ctrl = aw_addr_q == ADDR_TBG_CTRL;
  assign commit_count = w_data_masked[PLAN_COUNT_W-1:0];
  assign commit_too_big = commit_count > PLAN_COUNT_W'(unsigned'(PLAN_ENTRIES));
  assign wr_win_full = &w_strb_q;

  // A write waits while a new time offset is on its way to the plan's copy, because the copy
  // port takes one item per cycle.
  assign wr_ready = aw_held_q && w_held_q && !b_valid_q && (wr_state_q == WR_IDLE)
      && !time_load_q && !time_apply_q;
  assign wr_do_win = wr_ready && ((wr_is_win) || (wr_is_commit && !commit_too_big));
  assign wr_do_reg = wr_ready && !wr_do_win;

  // READ DECODE
  logic rd_ready;
  logic rd_is_win;
  logic rd_do_win;
  logic rd_do_reg;
  logic rd_hit;
  logic [DATA_W-1:0] rd_value;
  logic [DATA_W-1:0] status_word;
  logic [DATA_W-1:0] tbg_status_word;
  logic [NUM_RW-1:0][DATA_W-1:0] readback_words;
  logic [DATA_W-1:0] refresh_fixes_q;
  logic [DATA_W-1:0] refresh_passes_q;
  logic [11:0] refresh_last_q;
  logic tbg_rejected_q;
  logic win_issue_write;
  logic win_issue_read;
  logic merge_issue;

  assign rd_ready = ar_held_q && !r_valid_q && !rd_win_wait_q;
  assign rd_is_win = ar_addr_q[AXIL_ADDR_W-1:AXIL_ADDR_W-2] == 2'b01;

  // The write side owns the window port when both want it in one cycle.
  assign win_issue_write = wr_do_win;
  assign win_issue_read = rd_ready && rd_is_win && !win_issue_write && !merge_issue;
  assign rd_do_win = win_issue_read;
  assign rd_do_reg = rd_ready && !rd_is_win;

  assign status_word = {
    25'd0,
    report_host_status.overflow,
    plan_host_status.strobe_early,
    plan_host_status.draining,
    plan_host_status.commit_pending,
    plan_host_status.active_bank,
    plan_host_status.bank_valid
  };

  assign tbg_status_word = {
    18'd0,
    tbg_host_status.check_ctx,
    tbg_host_status.no_context,
    tbg_host_status.checked,
    tbg_host_status.checking,
    tbg_host_status.stopped,
    tbg_rejected_q,
    tbg_host_status.sent,
    tbg_host_status.sending,
    tbg_host_status.armed
  };

  always_comb begin
    rd_value = '0;
    rd_hit   = 1'b1;
    case (ar_addr_q)
      ADDR_ID: rd_value = BLOCK_ID;
      ADDR_STATUS: rd_value = status_word;
      ADDR_IRQ_STATUS: rd_value = DATA_W'(irq_status_q);
      ADDR_FRAME: rd_value = DATA_W'(plan_host_status.frame);
      ADDR_TIME_LO: rd_value = plan_host_status.time_now[31:0];
      ADDR_TIME_HI: rd_value = DATA_W'(time_hi_latch_q);
      ADDR_STROBE_TIME_LO: rd_value = plan_host_status.strobe_time[31:0];
      ADDR_STROBE_TIME_HI: rd_value = DATA_W'(plan_host_status.strobe_time[TICK_W-1:32]);
      ADDR_PLAN_COMMIT: rd_value = '0;
      ADDR_TBG_CTRL: rd_value = '0;
      ADDR_FRONT_GAIN: rd_value = DATA_W'(front_host_status.gain);
      ADDR_FRONT_POWER: rd_value = DATA_W'(front_host_status.window_power);
      ADDR_FRONT_EVENTS: rd_value = {front_host_status.attack_count, front_host_status.clip_count};
      ADDR_REC_SENT: rd_value = report_host_status.records_sent;
      ADDR_REC_LOST: rd_value = DATA_W'(report_host_status.lost_records);
      ADDR_OUT_PACKETS: rd_value = out_host_status.packets_sent;
      ADDR_OUT_DROPPED: rd_value = out_host_status.bursts_dropped;
      ADDR_OUT_FREE_PAGES: rd_value = DATA_W'(out_host_status.free_pages);
      ADDR_CTX_BUSY_LO: rd_value = plan_host_status.ctx_busy[31:0];
      ADDR_CTX_BUSY_HI: rd_value = plan_host_status.ctx_busy[63:32];
      ADDR_REFRESH_FIXES: rd_value = refresh_fixes_q;
      ADDR_REFRESH_PASSES: rd_value = refresh_passes_q;
      ADDR_REFRESH_LAST: rd_value = DATA_W'(refresh_last_q);
      ADDR_TBG_STATUS: rd_value = tbg_status_word;
      ADDR_TBG_BITS: rd_value = tbg_host_status.bits;
      ADDR_TBG_ERRORS: rd_value = tbg_host_status.errors;
      default: begin
        rd_hit = 1'b0;
        for (int r = 0; r < NUM_RW; r++) begin
          if (ar_addr_q == RW_ADDR[r]) begin
            rd_value = readback_words[r];
            rd_hit   = 1'b1;
          end
        end
      end
    endcase
  end

  // PLAN WINDOW REQUESTS
  logic win_rsp_write;
  logic win_rsp_read;
  logic win_rsp_merge;
  logic [DATA_W-1:0] merged_word;

  assign win_rsp_read = win_pend_valid_q[PLAN_WIN_LATENCY-1]
      && (win_pend_tag_q[PLAN_WIN_LATENCY-1] == TAG_READ);
  assign win_rsp_write = win_pend_valid_q[PLAN_WIN_LATENCY-1]
      && (win_pend_tag_q[PLAN_WIN_LATENCY-1] == TAG_WRITE);
  assign win_rsp_merge = win_pend_valid_q[PLAN_WIN_LATENCY-1]
      && (win_pend_tag_q[PLAN_WIN_LATENCY-1] == TAG_MERGE);

  // A partial write to the window reads the old word first and merges.
  assign merged_word = (plan_host_win_rsp.rdata & ~w_strb_bits) | w_data_masked;
  assign merge_issue = win_rsp_merge && !plan_host_win_rsp.error;

  always_comb begin
    host_plan_win_valid = 1'b0;
    host_plan_win_req   = '0;
    if (merge_issue) begin
      host_plan_win_valid     = 1'b1;
      host_plan_win_req.write = 1'b1;
      host_plan_win_req.addr  = aw_addr_q[PLAN_WIN_ADDR_W+1:2];
      host_plan_win_req.wdata = merged_word;
    end else if (win_issue_write) begin
      host_plan_win_valid      = 1'b1;
      host_plan_win_req.commit = wr_is_commit;
      host_plan_win_req.write  = wr_is_commit || wr_win_full;
      host_plan_win_req.addr   = wr_is_commit ? '0 : aw_addr_q[PLAN_WIN_ADDR_W+1:2];
      host_plan_win_req.wdata  = wr_is_commit ? DATA_W'(commit_count) : w_data_q;
    end else if (win_issue_read) begin
      host_plan_win_valid    = 1'b1;
      host_plan_win_req.addr = ar_addr_q[PLAN_WIN_ADDR_W+1:2];
    end
  end

  // A merge reissue and a new request never meet: the write side is busy
  // waiting for the merge, and a read is held off in that cycle.
  logic [1:0] issue_tag;
  always_comb begin
    if (merge_issue) begin
      issue_tag = TAG_WRITE;
    end else if (win_issue_write) begin
      issue_tag = (wr_is_commit || wr_win_full) ? TAG_WRITE : TAG_MERGE;
    end else begin
      issue_tag = TAG_READ;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_pend_valid_q <= '0;
      win_pend_tag_q   <= '0;
    end else begin
      win_pend_valid_q  <= {win_pend_valid_q[PLAN_WIN_LATENCY-2:0], host_plan_win_valid};
      win_pend_tag_q[0] <= issue_tag;
      for (int i = 1; i < PLAN_WIN_LATENCY; i++) begin
        win_pend_tag_q[i] <= win_pend_tag_q[i-1];
      end
    end
  end

  // WRITE CHANNEL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q  <= 1'b0;
      aw_addr_q  <= '0;
      w_held_q   <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= RESP_OKAY;
      wr_state_q <= WR_IDLE;
    end else begin
      if (aw_fire) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
      end
      if (w_fire) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (b_fire) begin
        b_valid_q <= 1'b0;
      end

      case (wr_state_q)
        WR_IDLE: begin
          if (wr_do_win) begin
            wr_state_q <= (wr_is_commit || wr_win_full) ? WR_WIN_WAIT : WR_MERGE_WAIT;
          end else if (wr_do_reg) begin
            aw_held_q <= 1'b0;
            w_held_q <= 1'b0;
            b_valid_q <= 1'b1;
            b_resp_q  <= ((wr_is_rw || wr_is_ro || wr_is_irq_status || wr_is_time_lo
                          || wr_is_time_hi || wr_is_tbg_ctrl) && !tbg_start_refused)
                ? RESP_OKAY : RESP_SLVERR;
          end
        end
        WR_MERGE_WAIT: begin
          if (win_rsp_merge) begin
            if (plan_host_win_rsp.error) begin
              aw_held_q  <= 1'b0;
              w_held_q   <= 1'b0;
              b_valid_q  <= 1'b1;
              b_resp_q   <= RESP_SLVERR;
              wr_state_q <= WR_IDLE;
            end else begin
              wr_state_q <= WR_WIN_WAIT;
            end
          end
        end
        WR_WIN_WAIT: begin
          if (win_rsp_write) begin
            aw_held_q  <= 1'b0;
            w_held_q   <= 1'b0;
            b_valid_q  <= 1'b1;
            b_resp_q   <= plan_host_win_rsp.error ? RESP_SLVERR : RESP_OKAY;
            wr_state_q <= WR_IDLE;
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  // READ CHANNEL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q     <= 1'b0;
      ar_addr_q     <= '0;
      r_valid_q     <= 1'b0;
      r_resp_q      <= RESP_OKAY;
      r_data_q      <= '0;
      rd_win_wait_q <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
      end
      if (r_fire) begin
        r_valid_q <= 1'b0;
      end
      if (rd_do_reg) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_resp_q  <= rd_hit ? RESP_OKAY : RESP_SLVERR;
        r_data_q  <= rd_value;
      end
      if (rd_do_win) begin
        rd_win_wait_q <= 1'b1;
      end
      if (win_rsp_read) begin
        ar_held_q     <= 1'b0;
        rd_win_wait_q <= 1'b0;
        r_valid_q     <= 1'b1;
        r_resp_q      <= RESP_OKAY;
        r_data_q      <= plan_host_win_rsp.rdata;
      end
    end
  end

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

  // READ-WRITE REGISTERS
  // The next value of every register is formed here so that a write reaches the golden and
  // the operational copy at the same edge.
  logic reg_write;
  logic [NUM_RW-1:0][DATA_W-1:0] rw_d;
  logic [TICK_W-1:0] time_target_q;
  logic [TICK_W-1:0] time_tick_q;

  assign reg_write = wr_do_reg;

  always_comb begin
    for (int r = 0; r < NUM_RW; r++) begin
      rw_d[r] = rw_q[r];
      if (reg_write && wr_rw_hit[r]) begin
        rw_d[r] = (rw_q[r] & ~(w_strb_bits & RW_MASK[r])) | (w_data_q & w_strb_bits & RW_MASK[r]);
      end
    end
  end

  for (genvar r = 0; r < NUM_RW; r++) begin : g_rw
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rw_q[r] <= RW_RESET[r];
      end else if (reg_write && wr_rw_hit[r]) begin
        rw_q[r] <= rw_d[r];
      end
    end
  end

  // HOST TIME
  // The offset that makes host time read the written value in the cycle of the TIME_HI write
  // is the written value minus the free timebase of that cycle. Both are registered in that
  // cycle, the subtraction fills the golden register in the next, and the plan's copy takes
  // the golden value one cycle later, so the 48-bit arithmetic sits between registers alone.
  logic [TICK_W-1:0] time_written;
  assign time_written = {w_data_masked[15:0], time_lo_wr_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_lo_wr_q    <= '0;
      time_hi_latch_q <= '0;
      time_offset_q   <= '0;
      time_load_q     <= 1'b0;
      time_apply_q    <= 1'b0;
      time_target_q   <= '0;
      time_tick_q     <= '0;
    end else begin
      time_load_q  <= reg_write && wr_is_time_hi;
      time_apply_q <= time_load_q;
      if (reg_write && wr_is_time_lo) begin
        time_lo_wr_q <= (time_lo_wr_q & ~w_strb_bits) | w_data_masked;
      end
      if (reg_write && wr_is_time_hi) begin
        time_target_q <= time_written;
        time_tick_q   <= plan_host_tick;
      end
      if (time_load_q) begin
        time_offset_q <= time_target_q - time_tick_q;
      end
      if (rd_do_reg && (ar_addr_q == ADDR_TIME_LO)) begin
        time_hi_latch_q <= plan_host_status.time_now[TICK_W-1:32];
      end
    end
  end

  // OPERATIONAL COPIES
  // DATAPATH_RESET has no operational copy, so that bit of the next golden value and of the
  // item mask is left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  jh_cfg_t golden_next;
  jh_cfg_t copy_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  jh_cfg_t copy_cfg;
  logic host_copy_write;
  logic copy_write;
  logic [ITEM_W-1:0] copy_item;
  logic [ITEM_W-1:0] write_item;

  assign golden_next = cfg_from_words(rw_d, time_offset_q);

  always_comb begin
    copy_cfg                = '0;
    copy_cfg.front          = copy_host_front;
    copy_cfg.sob            = copy_host_sob;
    copy_cfg.loops          = copy_host_loops;
    copy_cfg.plan           = copy_host_plan;
    copy_cfg.datapath_reset = rw_q[RW_CTRL][0];
  end

  assign readback_words = words_from_cfg(copy_cfg, rw_q);

  always_comb begin
    write_item = ITEM_TIME;
    for (int r = 0; r < NUM_RW; r++) begin
      if (wr_rw_hit[r]) begin
        write_item = ITEM_W'(unsigned'(r));
      end
    end
  end

  // REFRESH SEQUENCER
  logic refresh_active_q;
  logic [ITEM_W-1:0] refresh_item_q;
  logic [REFRESH_PERIOD_W-1:0] refresh_idle_q;
  logic [REFRESH_PERIOD_W-1:0] refresh_period;
  logic refresh_visit;
  logic refresh_differs;
  logic refresh_fix_q;
  logic [ITEM_W-1:0] refresh_fix_item_q;
  logic period_write;
  logic [ITEM_W-1:0] refresh_next_item;
  logic [11:0] fix_address;

  always_comb begin
    fix_address = ADDR_TIME_HI[11:0];
    for (int r = 0; r < NUM_RW; r++) begin
      if (refresh_fix_item_q == ITEM_W'(unsigned'(r))) begin
        fix_address = RW_ADDR[r][11:0];
      end
    end
  end

  assign host_copy_write = (reg_write && |(wr_rw_hit & RW_IS_CFG)) || time_apply_q;
  assign refresh_visit = refresh_active_q && !host_copy_write;
  assign copy_write = host_copy_write || refresh_visit;
  assign copy_item = time_apply_q ? ITEM_TIME : (host_copy_write ? write_item : refresh_item_q);
  assign copy_mask = item_mask(copy_item);
  assign refresh_period = rw_q[RW_REFRESH_PERIOD][REFRESH_PERIOD_W-1:0];
  assign period_write = reg_write && wr_rw_hit[RW_REFRESH_PERIOD];

  always_comb begin
    refresh_differs = 1'b0;
    if (refresh_item_q == ITEM_TIME) begin
      refresh_differs = copy_host_plan.time_offset != time_offset_q;
    end else begin
      for (int r = 0; r < NUM_RW; r++) begin
        if (RW_IS_CFG[r] && (refresh_item_q == ITEM_W'(unsigned'(r)))) begin
          refresh_differs = readback_words[r] != rw_q[r];
        end
      end
    end
  end

  always_comb begin
    if (refresh_item_q == ITEM_FIRST) begin
      refresh_next_item = ITEM_W'(RW_GUARD);
    end else if (refresh_item_q == ITEM_LAST_REG) begin
      refresh_next_item = ITEM_TIME;
    end else begin
      refresh_next_item = refresh_item_q + 1'b1;
    end
  end

  assign host_front_copy_valid = copy_write && (|copy_mask.front);
  assign host_front_copy_mask  = copy_mask.front;
  assign host_front_copy_data  = golden_next.front;
  assign host_sob_copy_valid   = copy_write && (|copy_mask.sob);
  assign host_sob_copy_mask    = copy_mask.sob;
  assign host_sob_copy_data    = golden_next.sob;
  assign host_loops_copy_valid = copy_write && (|copy_mask.loops);
  assign host_loops_copy_mask  = copy_mask.loops;
  assign host_loops_copy_data  = golden_next.loops;
  assign host_plan_copy_valid  = copy_write && (|copy_mask.plan);
  assign host_plan_copy_mask   = copy_mask.plan;
  assign host_plan_copy_data   = golden_next.plan;
  assign host_all_dp_reset     = rw_q[RW_CTRL][0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_active_q   <= 1'b0;
      refresh_item_q     <= ITEM_FIRST;
      refresh_idle_q     <= '0;
      refresh_fix_q      <= 1'b0;
      refresh_fix_item_q <= '0;
      refresh_fixes_q    <= '0;
      refresh_passes_q   <= '0;
      refresh_last_q     <= '0;
    end else begin
      refresh_fix_q <= refresh_visit && refresh_differs;
      if (refresh_visit) begin
        refresh_fix_item_q <= refresh_item_q;
      end

      if (refresh_active_q) begin
        if (refresh_visit) begin
          refresh_item_q <= refresh_next_item;
          if (refresh_item_q == ITEM_TIME) begin
            refresh_active_q <= 1'b0;
            refresh_passes_q <= refresh_passes_q + 1'b1;
            refresh_idle_q   <= '0;
          end
        end
      end else if (period_write) begin
        refresh_idle_q <= '0;
      end else if (refresh_period != '0) begin
        if (refresh_idle_q == refresh_period - 1'b1) begin
          refresh_active_q <= 1'b1;
          refresh_item_q   <= ITEM_FIRST;
          refresh_idle_q   <= '0;
        end else begin
          refresh_idle_q <= refresh_idle_q + 1'b1;
        end
      end

      if (refresh_fix_q) begin
        refresh_fixes_q <= refresh_fixes_q + 1'b1;
        refresh_last_q  <= fix_address;
      end
    end
  end

  // TEST BURST GENERATOR
  logic tbg_busy;
  logic tbg_start_write;
  logic tbg_abort_write;
  logic tbg_format_bad;
  logic [LEN_W-1:0] tbg_length;

  logic tbg_pending_q;  // START accepted, the generator commanded in the next cycle
  logic tbg_pending_arm_q;
  logic [TICK_W-1:0] tbg_start_host_q;

  assign tbg_busy = tbg_host_status.armed || tbg_host_status.sending || tbg_pending_q
      || host_tbg_start;
  assign tbg_abort_write = wr_is_tbg_ctrl && w_data_masked[1];
  assign tbg_start_write = wr_is_tbg_ctrl && w_data_masked[0] && !w_data_masked[1];
  assign tbg_start_refused = tbg_start_write && tbg_busy;
  assign tbg_length = rw_q[RW_TBG_FORMAT][LEN_W-1:0];
  assign tbg_format_bad = (rw_q[RW_TBG_FORMAT][21:20] != MOD_QPSK)
      || (tbg_length < LEN_W'(unsigned'(LEN_MIN))) || (tbg_length > LEN_W'(unsigned'(LEN_MAX)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_tbg_start <= 1'b0;
      host_tbg_clear <= 1'b0;
      host_tbg_abort <= 1'b0;
      host_tbg_burst <= '0;
      tbg_rejected_q <= 1'b0;
      tbg_pending_q <= 1'b0;
      tbg_pending_arm_q <= 1'b0;
      tbg_start_host_q <= '0;
    end else begin
      host_tbg_abort <= reg_write && tbg_abort_write;
      host_tbg_clear <= tbg_pending_q;
      host_tbg_start <= tbg_pending_q && tbg_pending_arm_q;
      tbg_pending_q  <= reg_write && tbg_start_write && !tbg_busy;

      // The start tick is converted to the free timebase in the cycle after the write, so
      // the subtraction starts from registers.
      if (tbg_pending_q) begin
        host_tbg_burst.start_tick <= tbg_start_host_q - time_offset_q;
      end
      if (reg_write && tbg_start_write && !tbg_busy) begin
        tbg_pending_arm_q <= !tbg_format_bad;
        tbg_rejected_q <= tbg_format_bad;
        tbg_start_host_q <= {rw_q[RW_TBG_START_HI][15:0], rw_q[RW_TBG_START_LO]};
        host_tbg_burst.length <= tbg_length;
        host_tbg_burst.rate <= jh_rate_e'(rw_q[RW_TBG_FORMAT][17:16]);
        host_tbg_burst.bin <= rw_q[RW_TBG_FORMAT][28:24];
        host_tbg_burst.fixed <= rw_q[RW_TBG_FORMAT][31];
        host_tbg_burst.offset <= signed'(rw_q[RW_TBG_OFFSET]);
        host_tbg_burst.level <= rw_q[RW_TBG_LEVEL][TBG_LEVEL_W-1:0];
        host_tbg_burst.pattern <= rw_q[RW_TBG_PATTERN];
        host_tbg_burst.flip <= rw_q[RW_TBG_FLIP];
        host_tbg_burst.preamble <= {rw_q[RW_PREAMBLE_HI], rw_q[RW_PREAMBLE_LO]};
      end
    end
  end

  // INTERRUPTS
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic checked_prev_q;

  assign irq_event[0] = (report_host_status.overflow && !overflow_prev_q)
      || (report_host_status.lost_records != lost_prev_q);
  assign irq_event[1] = plan_host_status.strobe_early && !early_prev_q;
  assign irq_event[2] = out_host_status.bursts_dropped != dropped_prev_q;
  assign irq_event[3] = plan_host_status.frame != frame_prev_q;
  assign irq_event[4] = refresh_fix_q;
  assign irq_event[5] = tbg_host_status.checked && !checked_prev_q;
  assign irq_clear = (reg_write && wr_is_irq_status) ? w_data_masked[IRQ_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q    <= '0;
      overflow_prev_q <= 1'b0;
      lost_prev_q     <= '0;
      early_prev_q    <= 1'b0;
      dropped_prev_q  <= '0;
      frame_prev_q    <= '0;
      checked_prev_q  <= 1'b0;
      host_irq        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      overflow_prev_q <= report_host_status.overflow;
      lost_prev_q <= report_host_status.lost_records;
      early_prev_q <= plan_host_status.strobe_early;
      dropped_prev_q <= out_host_status.bursts_dropped;
      frame_prev_q <= plan_host_status.frame;
      checked_prev_q <= tbg_host_status.checked;
      host_irq <= |(((irq_status_q & ~irq_clear) | irq_event) & rw_q[RW_IRQ_ENABLE][IRQ_W-1:0]);
    end
  end

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
