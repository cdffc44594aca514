// Copy port to the operational configuration copies and their periodic refresh.
module jh_host_refresh
  import jh_pkg::*;
  import jh_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_RW-1:0][DATA_W-1:0] regs_all_words,
    input logic [NUM_RW-1:0][DATA_W-1:0] regs_refresh_next_words,
    input logic [NUM_RW-1:0]             regs_refresh_write_hit,
    input logic                          regs_refresh_write,
    input logic [TICK_W-1:0]             regs_all_time_offset,
    input logic                          regs_refresh_time_apply,

    output logic [NUM_RW-1:0][DATA_W-1:0] refresh_regs_readback,
    output logic [DATA_W-1:0]             refresh_regs_fixes,
    output logic [DATA_W-1:0]             refresh_regs_passes,
    output logic [      11:0]             refresh_regs_last,
    output logic                          refresh_regs_fix,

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
    input  jh_cfg_plan_t  copy_host_plan
);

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

  assign golden_next = cfg_from_words(regs_refresh_next_words, regs_all_time_offset);

  always_comb begin
    copy_cfg                = '0;
    copy_cfg.front          = copy_host_front;
    copy_cfg.sob            = copy_host_sob;
    copy_cfg.loops          = copy_host_loops;
    copy_cfg.plan           = copy_host_plan;
    copy_cfg.datapath_reset = regs_all_words[RW_CTRL][0];
  end

  assign refresh_regs_readback = words_from_cfg(copy_cfg, regs_all_words);

  always_comb begin
    write_item = ITEM_TIME;
    for (int r = 0; r < NUM_RW; r++) begin
      if (regs_refresh_write_hit[r]) begin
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
  logic [DATA_W-1:0] refresh_fixes_q;
  logic [DATA_W-1:0] refresh_passes_q;
  logic [11:0] refresh_last_q;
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

  assign host_copy_write = (regs_refresh_write && |(regs_refresh_write_hit & RW_IS_CFG))
      || regs_refresh_time_apply;
  assign refresh_visit = refresh_active_q && !host_copy_write;
  assign copy_write = host_copy_write || refresh_visit;
  assign copy_item = regs_refresh_time_apply ? ITEM_TIME
      : (host_copy_write ? write_item : refresh_item_q);
  assign copy_mask = item_mask(copy_item);
  assign refresh_period = regs_all_words[RW_REFRESH_PERIOD][REFRESH_PERIOD_W-1:0];
  assign period_write = regs_refresh_write && regs_refresh_write_hit[RW_REFRESH_PERIOD];

  always_comb begin
    refresh_differs = 1'b0;
    if (refresh_item_q == ITEM_TIME) begin
      refresh_differs = copy_host_plan.time_offset != regs_all_time_offset;
    end else begin
      for (int r = 0; r < NUM_RW; r++) begin
        if (RW_IS_CFG[r] && (refresh_item_q == ITEM_W'(unsigned'(r)))) begin
          refresh_differs = refresh_regs_readback[r] != regs_all_words[r];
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

  assign refresh_regs_fix    = refresh_fix_q;
  assign refresh_regs_fixes  = refresh_fixes_q;
  assign refresh_regs_passes = refresh_passes_q;
  assign refresh_regs_last   = refresh_last_q;

endmodule
