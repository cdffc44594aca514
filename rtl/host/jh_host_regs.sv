// Host register file: read-write registers, host time, status reads and interrupts.
module jh_host_regs
  import jh_pkg::*;
  import jh_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   axil_all_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] axil_all_write_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     DATA_W-1:0] axil_all_write_data,
    input  logic [     STRB_W-1:0] axil_all_write_strb,
    output logic                   regs_axil_write_ok,
    output logic                   regs_axil_write_hold,
    input  logic                   axil_regs_read,
    input  logic [AXIL_ADDR_W-1:0] axil_regs_read_addr,
    output logic [     DATA_W-1:0] regs_axil_read_data,
    output logic                   regs_axil_read_ok,

    output logic [NUM_RW-1:0][DATA_W-1:0] regs_all_words,
    output logic [NUM_RW-1:0][DATA_W-1:0] regs_refresh_next_words,
    output logic [NUM_RW-1:0]             regs_refresh_write_hit,
    output logic                          regs_refresh_write,
    output logic [TICK_W-1:0]             regs_all_time_offset,
    output logic                          regs_refresh_time_apply,

    input logic [NUM_RW-1:0][DATA_W-1:0] refresh_regs_readback,
    input logic [DATA_W-1:0]             refresh_regs_fixes,
    input logic [DATA_W-1:0]             refresh_regs_passes,
    input logic [      11:0]             refresh_regs_last,
    input logic                          refresh_regs_fix,
    input logic                          tbg_regs_rejected,

    input logic [TICK_W-1:0] plan_host_tick,

    input jh_tbg_status_t    tbg_host_status,
    input jh_front_status_t  front_host_status,
    input jh_plan_status_t   plan_host_status,
    input jh_report_status_t report_host_status,
    input jh_out_status_t    out_host_status,

    output logic host_irq
);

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

  // WRITE DECODE
  logic reg_write;
  logic [AXIL_ADDR_W-1:0] wr_addr;
  logic time_load_q;  // TIME_HI written in the previous cycle
  logic time_apply_q;  // new offset in the golden register, due in the plan's copy
  logic [DATA_W-1:0] w_strb_bits;
  logic [DATA_W-1:0] w_data_masked;
  logic wr_is_irq_status;
  logic wr_is_time_lo;
  logic wr_is_time_hi;
  logic wr_is_ro;
  logic wr_is_tbg_ctrl;
  logic wr_is_rw;
  logic [NUM_RW-1:0] wr_rw_hit;

  assign reg_write = axil_all_write;
  assign wr_addr   = axil_all_write_addr;

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      w_strb_bits[8*b+:8] = {8{axil_all_write_strb[b]}};
    end
  end

  assign w_data_masked = axil_all_write_data & w_strb_bits;

  always_comb begin
    for (int r = 0; r < NUM_RW; r++) begin
      wr_rw_hit[r] = wr_addr == RW_ADDR[r];
    end
  end

  assign wr_is_irq_status = wr_addr == ADDR_IRQ_STATUS;
  assign wr_is_time_lo = wr_addr == ADDR_TIME_LO;
  assign wr_is_time_hi = wr_addr == ADDR_TIME_HI;
  assign wr_is_rw = |wr_rw_hit;
  assign wr_is_ro = wr_addr inside {ADDR_ID, ADDR_STATUS, ADDR_FRAME, ADDR_STROBE_TIME_LO,
                                    ADDR_STROBE_TIME_HI, ADDR_FRONT_GAIN, ADDR_FRONT_POWER,
                                    ADDR_FRONT_EVENTS, ADDR_REC_SENT, ADDR_REC_LOST,
                                    ADDR_OUT_PACKETS, ADDR_OUT_DROPPED, ADDR_OUT_FREE_PAGES,
                                    ADDR_CTX_BUSY_LO, ADDR_CTX_BUSY_HI, ADDR_REFRESH_FIXES,
                                    ADDR_REFRESH_PASSES, ADDR_REFRESH_LAST, ADDR_TBG_STATUS,
                                    ADDR_TBG_BITS, ADDR_TBG_ERRORS};
  assign wr_is_tbg_ctrl = wr_addr == ADDR_TBG_CTRL;

  assign regs_axil_write_ok = wr_is_rw || wr_is_ro || wr_is_irq_status || wr_is_time_lo
      || wr_is_time_hi || wr_is_tbg_ctrl;

  // A write waits while a new time offset is on its way to the plan's copy, because the copy
  // port takes one item per cycle.
  assign regs_axil_write_hold = time_load_q || time_apply_q;

  // READ-WRITE REGISTERS
  // The next value of every register is formed here so that a write reaches the golden and
  // the operational copy at the same edge.
  logic [NUM_RW-1:0][DATA_W-1:0] rw_d;

  always_comb begin
    for (int r = 0; r < NUM_RW; r++) begin
      rw_d[r] = rw_q[r];
      if (reg_write && wr_rw_hit[r]) begin
        rw_d[r] = (rw_q[r] & ~(w_strb_bits & RW_MASK[r]))
            | (axil_all_write_data & w_strb_bits & RW_MASK[r]);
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

  assign regs_all_words = rw_q;
  assign regs_refresh_next_words = rw_d;
  assign regs_refresh_write_hit = wr_rw_hit;
  assign regs_refresh_write = reg_write;

  // HOST TIME
  // The offset that makes host time read the written value in the cycle of the TIME_HI write
  // is the written value minus the free timebase of that cycle. Both are registered in that
  // cycle, the subtraction fills the golden register in the next, and the plan's copy takes
  // the golden value one cycle later, so the 48-bit arithmetic sits between registers alone.
  logic [TICK_W-1:0] time_written;
  logic [TICK_W-1:0] time_target_q;
  logic [TICK_W-1:0] time_tick_q;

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
      if (axil_regs_read && (axil_regs_read_addr == ADDR_TIME_LO)) begin
        time_hi_latch_q <= plan_host_status.time_now[TICK_W-1:32];
      end
    end
  end

  assign regs_all_time_offset = time_offset_q;
  assign regs_refresh_time_apply = time_apply_q;

  // READ DECODE
  logic [DATA_W-1:0] status_word;
  logic [DATA_W-1:0] tbg_status_word;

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
    tbg_regs_rejected,
    tbg_host_status.sent,
    tbg_host_status.sending,
    tbg_host_status.armed
  };

  always_comb begin
    regs_axil_read_data = '0;
    regs_axil_read_ok   = 1'b1;
    case (axil_regs_read_addr)
      ADDR_ID: regs_axil_read_data = BLOCK_ID;
      ADDR_STATUS: regs_axil_read_data = status_word;
      ADDR_IRQ_STATUS: regs_axil_read_data = DATA_W'(irq_status_q);
      ADDR_FRAME: regs_axil_read_data = DATA_W'(plan_host_status.frame);
      ADDR_TIME_LO: regs_axil_read_data = plan_host_status.time_now[31:0];
      ADDR_TIME_HI: regs_axil_read_data = DATA_W'(time_hi_latch_q);
      ADDR_STROBE_TIME_LO: regs_axil_read_data = plan_host_status.strobe_time[31:0];
      ADDR_STROBE_TIME_HI: regs_axil_read_data = DATA_W'(plan_host_status.strobe_time[TICK_W-1:32]);
      ADDR_PLAN_COMMIT: regs_axil_read_data = '0;
      ADDR_TBG_CTRL: regs_axil_read_data = '0;
      ADDR_FRONT_GAIN: regs_axil_read_data = DATA_W'(front_host_status.gain);
      ADDR_FRONT_POWER: regs_axil_read_data = DATA_W'(front_host_status.window_power);
      ADDR_FRONT_EVENTS:
      regs_axil_read_data = {front_host_status.attack_count, front_host_status.clip_count};
      ADDR_REC_SENT: regs_axil_read_data = report_host_status.records_sent;
      ADDR_REC_LOST: regs_axil_read_data = DATA_W'(report_host_status.lost_records);
      ADDR_OUT_PACKETS: regs_axil_read_data = out_host_status.packets_sent;
      ADDR_OUT_DROPPED: regs_axil_read_data = out_host_status.bursts_dropped;
      ADDR_OUT_FREE_PAGES: regs_axil_read_data = DATA_W'(out_host_status.free_pages);
      ADDR_CTX_BUSY_LO: regs_axil_read_data = plan_host_status.ctx_busy[31:0];
      ADDR_CTX_BUSY_HI: regs_axil_read_data = plan_host_status.ctx_busy[63:32];
      ADDR_REFRESH_FIXES: regs_axil_read_data = refresh_regs_fixes;
      ADDR_REFRESH_PASSES: regs_axil_read_data = refresh_regs_passes;
      ADDR_REFRESH_LAST: regs_axil_read_data = DATA_W'(refresh_regs_last);
      ADDR_TBG_STATUS: regs_axil_read_data = tbg_status_word;
      ADDR_TBG_BITS: regs_axil_read_data = tbg_host_status.bits;
      ADDR_TBG_ERRORS: regs_axil_read_data = tbg_host_status.errors;
      default: begin
        regs_axil_read_ok = 1'b0;
        for (int r = 0; r < NUM_RW; r++) begin
          if (axil_regs_read_addr == RW_ADDR[r]) begin
            regs_axil_read_data = refresh_regs_readback[r];
            regs_axil_read_ok   = 1'b1;
          end
        end
      end
    endcase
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
  assign irq_event[4] = refresh_regs_fix;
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
