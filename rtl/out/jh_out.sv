// Soft-bit buffer: reservation, per-context packing, paged storage and the packet stream.
module jh_out
  import jh_pkg::*;
  import jh_out_pkg::*;
#(
    parameter int NUM_PAGES = OUT_PAGES  // smaller only in unit tests
) (
    input logic clk,
    input logic rst_n,
    input logic dp_rst_n,

    // Broadcast commands, of which the buffer takes a few fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    plan_all_arm_valid,
    input jh_arm_t plan_all_arm,

    input logic        [NUM_PIPES-1:0] sob_all_outcome_valid,
    input jh_outcome_t [NUM_PIPES-1:0] sob_all_outcome,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic          [NUM_LANES-1:0] demap_out_valid,
    input jh_llr_group_t [NUM_LANES-1:0] demap_out_llr,

    output logic           out_report_valid,
    output jh_reserve_t    out_report_reserve,
    output jh_out_status_t out_host_status,

    output logic                   m_axis_llr_tvalid,
    input  logic                   m_axis_llr_tready,
    output logic [     AXIS_W-1:0] m_axis_llr_tdata,
    output logic [AXIS_KEEP_W-1:0] m_axis_llr_tkeep,
    output logic                   m_axis_llr_tlast,
    output logic                   m_axis_llr_tuser
);

  localparam int LANE_CTX_W = CTX_W - 2;
  localparam int BANKS = 4;
  localparam int BANK_W = 2;
  localparam int ADDR_W = PAGE_W + WORD_W;
  localparam int BANK_DEPTH = NUM_PAGES * OUT_PAGE_WORDS / BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int PAGE_ADDR_W = $clog2(NUM_PAGES);
  localparam int PAGE_LLR_SHIFT = 10;  // 64 words of 16 LLRs
  localparam int DONE_DEPTH = 1024;
  localparam int SWEEP_DELAY = 3;

  // ARM: PLAN FIELDS AND PAGES NEEDED
  out_plan_t arm_plan;
  logic [LLR_COUNT_W-1:0] arm_llrs;
  logic arm_a_valid_q;
  logic [CTX_W-1:0] arm_a_ctx_q;
  logic [USED_W-1:0] arm_a_need_q;

  always_comb begin
    arm_plan.frame = plan_all_arm.frame;
    arm_plan.index = plan_all_arm.index;
    arm_plan.bin = plan_all_arm.entry.bin;
    arm_plan.rate = plan_all_arm.entry.rate;
    arm_plan.modulation = plan_all_arm.entry.modulation;
    arm_plan.length = plan_all_arm.entry.length;
    arm_plan.tick = plan_all_arm.entry.tick;
    if (plan_all_arm.entry.modulation == MOD_8PSK) begin
      arm_llrs = LLR_COUNT_W'(plan_all_arm.entry.length) * LLR_COUNT_W'(unsigned'(3));
    end else if (plan_all_arm.entry.modulation == MOD_16QAM) begin
      arm_llrs = LLR_COUNT_W'(plan_all_arm.entry.length) << 2;
    end else begin
      arm_llrs = LLR_COUNT_W'(plan_all_arm.entry.length) << 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_a_valid_q <= 1'b0;
      arm_a_ctx_q   <= '0;
      arm_a_need_q  <= '0;
    end else begin
      arm_a_valid_q <= plan_all_arm_valid;
      if (plan_all_arm_valid) begin
        arm_a_ctx_q <= plan_all_arm.ctx;
        arm_a_need_q <= USED_W'((arm_llrs + LLR_COUNT_W'(unsigned'((1 << PAGE_LLR_SHIFT) - 1)))
                                >> PAGE_LLR_SHIFT);
      end
    end
  end

  // CONTEXT TABLE
  logic [NUM_CTX-1:0] ctx_active_q;
  logic [NUM_CTX-1:0] ctx_detected_q;
  logic [NUM_CTX-1:0] ctx_dropped_q;
  logic [NUM_CTX-1:0][USED_W-1:0] ctx_reserved_q;
  logic [NUM_CTX-1:0][USED_W-1:0] ctx_used_q;
  logic [NUM_CTX-1:0][PAGE_W-1:0] ctx_head_q;
  logic [NUM_CTX-1:0][PAGE_W-1:0] ctx_cur_q;
  logic [NUM_CTX-1:0][WORD_W-1:0] ctx_word_q;
  logic [NUM_CTX-1:0][LLR_COUNT_W-1:0] ctx_count_q;

  // RESERVATION
  // Releases are summed a cycle ahead, and the sum joins the free count in
  // the cycle a reservation is checked, so a release counts first.
  logic [FREE_W-1:0] free_q;
  logic [FREE_W-1:0] release_q;
  logic [FREE_W-1:0] free_avail;
  logic reserve_ok;
  logic [1:0][7:0] miss_half_q;  // misses of pipes 0 to 3 and 4 to 7
  logic [USED_W-1:0] done_return_q;
  logic [USED_W-1:0] sweep_return_q;
  logic reader_free_q;

  assign free_avail = free_q + release_q;
  assign reserve_ok = FREE_W'(arm_a_need_q) <= free_avail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q             <= FREE_W'(unsigned'(NUM_PAGES));
      release_q          <= '0;
      out_report_valid   <= 1'b0;
      out_report_reserve <= '0;
    end else begin
      // The freed page rides in as a carry, so this stays two adders deep.
      release_q <= (FREE_W'(miss_half_q[0]) + FREE_W'(miss_half_q[1]))
          + (FREE_W'(done_return_q) + FREE_W'(sweep_return_q) + FREE_W'(reader_free_q));
      free_q <= free_avail - ((arm_a_valid_q && reserve_ok) ? FREE_W'(arm_a_need_q) : '0);
      out_report_valid <= arm_a_valid_q;
      if (arm_a_valid_q) begin
        out_report_reserve.ctx     <= arm_a_ctx_q;
        out_report_reserve.dropped <= !reserve_ok;
      end
    end
  end

  // MISSES RETURN THEIR RESERVATION
  logic [NUM_PIPES-1:0][USED_W-1:0] miss_pages_q;
  logic [NUM_PIPES-1:0] miss_now;
  logic [NUM_PIPES-1:0] detect_now;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      miss_now[p]   = sob_all_outcome_valid[p] && !sob_all_outcome[p].detected;
      detect_now[p] = sob_all_outcome_valid[p] && sob_all_outcome[p].detected;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_pages_q <= '0;
      miss_half_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        miss_pages_q[p] <= (miss_now[p] && ctx_active_q[sob_all_outcome[p].ctx])
            ? ctx_reserved_q[sob_all_outcome[p].ctx] : '0;
      end
      miss_half_q[0] <= (8'(miss_pages_q[0]) + 8'(miss_pages_q[1]))
          + (8'(miss_pages_q[2]) + 8'(miss_pages_q[3]));
      miss_half_q[1] <= (8'(miss_pages_q[4]) + 8'(miss_pages_q[5]))
          + (8'(miss_pages_q[6]) + 8'(miss_pages_q[7]));
    end
  end

  // LANE PACKERS
  logic [NUM_LANES-1:0] pack_valid;
  logic [NUM_LANES-1:0][LANE_CTX_W-1:0] pack_slot;
  logic [NUM_LANES-1:0][LLR_PER_BEAT-1:0][LLR_W-1:0] pack_data;
  logic [NUM_LANES-1:0][4:0] pack_count;
  logic [NUM_LANES-1:0] pack_last;
  logic [NUM_LANES-1:0] pack_pop;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_pack
    jh_out_pack #(
        .LANE_CTX_W(LANE_CTX_W)
    ) u_pack (
        .clk            (clk),
        .rst_n          (dp_rst_n),
        .demap_out_valid(demap_out_valid[lane]),
        .demap_out_llr  (demap_out_llr[lane]),
        .pack_word_valid(pack_valid[lane]),
        .pack_word_slot (pack_slot[lane]),
        .pack_word_data (pack_data[lane]),
        .pack_word_count(pack_count[lane]),
        .pack_word_last (pack_last[lane]),
        .pack_word_pop  (pack_pop[lane])
    );
  end

  // WRITER STAGE 0: LANE ARBITRATION
  logic w1_valid_q;
  logic [1:0] w1_lane_q;
  logic [LANE_CTX_W-1:0] w1_slot_q;
  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] w1_data_q;
  logic [4:0] w1_count_q;
  logic w1_last_q;
  logic w1_advance;
  logic w1_ready;
  logic [1:0] rr_q;
  logic pick_valid;
  logic [1:0] pick_lane;

  assign w1_ready = !w1_valid_q || w1_advance;

  always_comb begin
    pick_valid = 1'b0;
    pick_lane  = rr_q;
    for (int i = NUM_LANES - 1; i >= 0; i--) begin
      if (pack_valid[rr_q+2'(unsigned'(i))]) begin
        pick_valid = 1'b1;
        pick_lane  = rr_q + 2'(unsigned'(i));
      end
    end
  end

  always_comb begin
    pack_pop = '0;
    pack_pop[pick_lane] = pick_valid && w1_ready;
  end

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      w1_valid_q <= 1'b0;
      rr_q       <= '0;
    end else if (w1_ready) begin
      w1_valid_q <= pick_valid;
      if (pick_valid) begin
        rr_q <= pick_lane + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w1_ready && pick_valid) begin
      w1_lane_q  <= pick_lane;
      w1_slot_q  <= pack_slot[pick_lane];
      w1_data_q  <= pack_data[pick_lane];
      w1_count_q <= pack_count[pick_lane];
      w1_last_q  <= pack_last[pick_lane];
    end
  end

  // WRITER STAGE 1: PAGE, ADDRESS AND WRITE
  logic [CTX_W-1:0] w1_ctx;
  logic w1_active;
  logic w1_writes;
  logic w1_need_page;
  logic [PAGE_W-1:0] w1_page;
  logic [BANK_W-1:0] w1_bank;
  logic w1_stall;
  logic w1_done;
  logic [USED_W-1:0] w1_used_next;
  logic [PAGE_W-1:0] w1_head_next;
  logic [LLR_COUNT_W-1:0] w1_count_next;
  logic [AXIS_W-1:0] w1_word;

  logic pool_valid;
  logic [PAGE_W-1:0] pool_page;
  logic pool_pop;
  logic reader_read;
  logic [ADDR_W-1:0] reader_addr;
  // The banks take only the word address within a bank from the next address.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ADDR_W-1:0] reader_addr_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w1_ctx = {w1_lane_q, w1_slot_q};
  assign w1_active = ctx_active_q[w1_ctx];
  assign w1_writes = w1_valid_q && w1_active && !ctx_dropped_q[w1_ctx] && (w1_count_q != '0);
  assign w1_need_page = ctx_word_q[w1_ctx] == '0;
  assign w1_page = w1_need_page ? pool_page : ctx_cur_q[w1_ctx];
  assign w1_bank = ctx_word_q[w1_ctx][BANK_W-1:0];

  assign w1_stall = w1_writes && w1_need_page && !pool_valid;
  assign w1_advance = w1_valid_q && !w1_stall;
  assign w1_done = w1_advance && w1_active && w1_last_q;
  assign pool_pop = w1_writes && w1_need_page && !w1_stall;

  assign w1_used_next = ctx_used_q[w1_ctx] + USED_W'(pool_pop);
  assign w1_head_next = (pool_pop && ctx_used_q[w1_ctx] == '0) ? pool_page : ctx_head_q[w1_ctx];
  assign w1_count_next = ctx_count_q[w1_ctx] + (w1_writes ? LLR_COUNT_W'(w1_count_q) : '0);

  // Each LLR is sign-extended into its byte.
  always_comb begin
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      w1_word[8*i+:8] = unsigned'(8'(signed'(w1_data_q[i])));
    end
  end

  // WRITER STAGE 2: COMPLETION
  // This stage runs on the system reset, so a burst whose last word was
  // written just before a datapath reset still leaves as a packet.
  logic w2_valid_q;
  logic [CTX_W-1:0] w2_ctx_q;
  logic [PAGE_W-1:0] w2_head_q;
  logic [USED_W-1:0] w2_used_q;
  logic [LLR_COUNT_W-1:0] w2_count_q;
  logic w2_dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w2_valid_q    <= 1'b0;
      w2_ctx_q      <= '0;
      w2_head_q     <= '0;
      w2_used_q     <= '0;
      w2_count_q    <= '0;
      w2_dropped_q  <= 1'b0;
      done_return_q <= '0;
    end else begin
      w2_valid_q    <= w1_done;
      done_return_q <= w1_done ? ctx_reserved_q[w1_ctx] - w1_used_next : '0;
      if (w1_done) begin
        w2_ctx_q     <= w1_ctx;
        w2_head_q    <= w1_head_next;
        w2_used_q    <= w1_used_next;
        w2_count_q   <= ctx_dropped_q[w1_ctx] ? '0 : w1_count_next;
        w2_dropped_q <= ctx_dropped_q[w1_ctx];
      end
    end
  end

  // DATAPATH RESET SWEEP
  // After a datapath reset every burst still held is closed: one that was
  // detected leaves as a dropped descriptor and frees the pages it wrote,
  // one that was not returns its reservation quietly.
  typedef enum logic [1:0] {
    SWEEP_IDLE,
    SWEEP_WAIT,
    SWEEP_RUN
  } sweep_state_e;

  logic dp_alive_q;
  sweep_state_e sweep_state_q;
  logic sweep_armed_q;
  logic [CTX_W-1:0] sweep_ctx_q;
  logic [1:0] sweep_wait_q;
  logic sweep_hit;
  logic [NUM_CTX-1:0] sweep_stale_q;  // held when the sweep began
  logic sweep_push_q;
  logic [CTX_W-1:0] sweep_push_ctx_q;
  logic [PAGE_W-1:0] sweep_push_head_q;
  logic [USED_W-1:0] sweep_push_used_q;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dp_alive_q <= 1'b0;
    end else begin
      dp_alive_q <= 1'b1;
    end
  end

  // Only bursts held when the sweep begins are closed, so a context armed
  // after the datapath reset ends is left alone.
  assign sweep_hit = (sweep_state_q == SWEEP_RUN) && ctx_active_q[sweep_ctx_q]
      && sweep_stale_q[sweep_ctx_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_state_q     <= SWEEP_IDLE;
      sweep_armed_q     <= 1'b0;
      sweep_ctx_q       <= '0;
      sweep_wait_q      <= '0;
      sweep_push_q      <= 1'b0;
      sweep_push_ctx_q  <= '0;
      sweep_push_head_q <= '0;
      sweep_push_used_q <= '0;
      sweep_return_q    <= '0;
    end else begin
      sweep_push_q   <= sweep_hit && ctx_detected_q[sweep_ctx_q];
      sweep_return_q <= sweep_hit ? ctx_reserved_q[sweep_ctx_q] - ctx_used_q[sweep_ctx_q] : '0;
      if (sweep_hit) begin
        sweep_push_ctx_q  <= sweep_ctx_q;
        sweep_push_head_q <= ctx_head_q[sweep_ctx_q];
        sweep_push_used_q <= ctx_used_q[sweep_ctx_q];
      end
      case (sweep_state_q)
        SWEEP_IDLE: begin
          if (dp_alive_q) begin
            sweep_armed_q <= 1'b1;
          end else if (sweep_armed_q) begin
            sweep_state_q <= SWEEP_WAIT;
            sweep_wait_q  <= 2'(SWEEP_DELAY);
          end
        end
        SWEEP_WAIT: begin
          sweep_wait_q <= sweep_wait_q - 1'b1;
          if (sweep_wait_q == '0) begin
            sweep_state_q <= SWEEP_RUN;
            sweep_ctx_q   <= '0;
          end
        end
        SWEEP_RUN: begin
          sweep_ctx_q <= sweep_ctx_q + 1'b1;
          if (sweep_ctx_q == CTX_W'(unsigned'(NUM_CTX - 1))) begin
            sweep_state_q <= SWEEP_IDLE;
            sweep_armed_q <= 1'b0;
          end
        end
        default: sweep_state_q <= SWEEP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_stale_q <= '0;
    end else if (sweep_state_q == SWEEP_WAIT && sweep_wait_q == '0) begin
      sweep_stale_q <= ctx_active_q;
    end else if (arm_a_valid_q) begin
      sweep_stale_q[arm_a_ctx_q] <= 1'b0;
    end
  end

  // CONTEXT TABLE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_active_q   <= '0;
      ctx_detected_q <= '0;
      ctx_dropped_q  <= '0;
      ctx_reserved_q <= '0;
      ctx_used_q     <= '0;
      ctx_head_q     <= '0;
      ctx_cur_q      <= '0;
      ctx_word_q     <= '0;
      ctx_count_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (arm_a_valid_q && arm_a_ctx_q == CTX_W'(unsigned'(c))) begin
          ctx_active_q[c]   <= 1'b1;
          ctx_detected_q[c] <= 1'b0;
          ctx_dropped_q[c]  <= !reserve_ok;
          ctx_reserved_q[c] <= reserve_ok ? arm_a_need_q : '0;
          ctx_used_q[c]     <= '0;
          ctx_word_q[c]     <= '0;
          ctx_count_q[c]    <= '0;
        end else if (sweep_hit && sweep_ctx_q == CTX_W'(unsigned'(c))) begin
          ctx_active_q[c] <= 1'b0;
        end else if (w1_advance && w1_ctx == CTX_W'(unsigned'(c)) && w1_active) begin
          if (w1_writes) begin
            ctx_word_q[c]  <= ctx_word_q[c] + 1'b1;
            ctx_count_q[c] <= w1_count_next;
            ctx_used_q[c]  <= w1_used_next;
            ctx_head_q[c]  <= w1_head_next;
            ctx_cur_q[c]   <= w1_page;
          end
          if (w1_last_q) begin
            ctx_active_q[c] <= 1'b0;
          end
        end
        for (int p = 0; p < NUM_PIPES; p++) begin
          if (sob_all_outcome[p].ctx == CTX_W'(unsigned'(c))) begin
            if (detect_now[p]) begin
              ctx_detected_q[c] <= 1'b1;
            end
            if (miss_now[p]) begin
              ctx_active_q[c] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // PLAN FIELDS PER CONTEXT
  logic plan_read;
  logic [CTX_W-1:0] plan_read_ctx;
  out_plan_t plan_rdata;

  assign plan_read = (sweep_state_q == SWEEP_RUN) ? sweep_hit : w1_done;
  assign plan_read_ctx = (sweep_state_q == SWEEP_RUN) ? sweep_ctx_q : w1_ctx;

  jh_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH($bits(out_plan_t))
  ) u_plan_ram (
      .clk    (clk),
      .wr_en  (plan_all_arm_valid),
      .wr_addr(plan_all_arm.ctx),
      .wr_data(arm_plan),
      .rd_en  (plan_read),
      .rd_addr(plan_read_ctx),
      .rd_data(plan_rdata)
  );

  // COMPLETED BURSTS
  logic done_push;
  out_done_t done_entry;
  logic done_valid;
  out_done_t done_head;
  logic done_pop;
  // Fill levels are watched by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic done_full;
  logic free_list_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    done_push             = w2_valid_q || sweep_push_q;
    done_entry.frame      = plan_rdata.frame;
    done_entry.index      = plan_rdata.index;
    done_entry.bin        = plan_rdata.bin;
    done_entry.rate       = plan_rdata.rate;
    done_entry.modulation = plan_rdata.modulation;
    done_entry.length     = plan_rdata.length;
    done_entry.tick       = plan_rdata.tick;
    if (w2_valid_q) begin
      done_entry.ctx       = w2_ctx_q;
      done_entry.head      = w2_head_q;
      done_entry.used      = w2_used_q;
      done_entry.llr_count = w2_count_q;
      done_entry.dropped   = w2_dropped_q;
    end else begin
      done_entry.ctx       = sweep_push_ctx_q;
      done_entry.head      = sweep_push_head_q;
      done_entry.used      = sweep_push_used_q;
      done_entry.llr_count = '0;
      done_entry.dropped   = 1'b1;
    end
  end

  jh_out_fifo #(
      .DEPTH(DONE_DEPTH),
      .WIDTH($bits(out_done_t))
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (done_push),
      .push_data (done_entry),
      .full      (done_full),
      .head_valid(done_valid),
      .head_data (done_head),
      .pop       (done_pop)
  );

  // FREE PAGES
  // Pages never used since reset are handed out by a counter, so the free
  // list needs no initialization.
  logic [FREE_W-1:0] fresh_q;
  logic free_list_valid;
  logic [PAGE_W-1:0] free_list_head;
  logic page_free;
  logic [PAGE_W-1:0] page_free_num;

  assign pool_valid = free_list_valid || (fresh_q != FREE_W'(unsigned'(NUM_PAGES)));
  assign pool_page  = free_list_valid ? free_list_head : fresh_q[PAGE_W-1:0];

  jh_out_fifo #(
      .DEPTH(NUM_PAGES),
      .WIDTH(PAGE_W)
  ) u_free_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (page_free),
      .push_data (page_free_num),
      .full      (free_list_full),
      .head_valid(free_list_valid),
      .head_data (free_list_head),
      .pop       (pool_pop && free_list_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q       <= '0;
      reader_free_q <= 1'b0;
    end else begin
      if (pool_pop && !free_list_valid) begin
        fresh_q <= fresh_q + 1'b1;
      end
      reader_free_q <= page_free;
    end
  end

  // PAGE LINKS
  // A link is written a cycle after its page is taken, like the buffer words,
  // and long before the reader can follow it.
  logic link_read;
  logic [PAGE_W-1:0] link_addr;
  logic [PAGE_W-1:0] link_rdata;
  logic link_write_q;
  logic [PAGE_ADDR_W-1:0] link_write_addr_q;
  logic [PAGE_W-1:0] link_write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_write_q <= 1'b0;
    end else begin
      link_write_q <= pool_pop && ctx_used_q[w1_ctx] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid_q) begin
      link_write_addr_q <= ctx_cur_q[w1_ctx][PAGE_ADDR_W-1:0];
      link_write_data_q <= pool_page;
    end
  end

  jh_ram_1r1w #(
      .DEPTH(NUM_PAGES),
      .WIDTH(PAGE_W)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (link_write_q),
      .wr_addr(link_write_addr_q),
      .wr_data(link_write_data_q),
      .rd_en  (link_read),
      .rd_addr(link_addr[PAGE_ADDR_W-1:0]),
      .rd_data(link_rdata)
  );

  // BUFFER WRITE STAGE
  // The buffer is written from registers a cycle after the writer decides, so
  // the context lookup stays off the macro pins. A reader access to the bank
  // written in that cycle waits. This stage runs on the system reset like the
  // completion stage, so a word accepted before a datapath reset still lands.
  // Each bank's address is chosen a cycle ahead, between the word being
  // written and the reader's next address, and held in a register of its own,
  // because the macro pins of a bank are too heavy a load behind a select.
  logic [BANKS-1:0] bank_write_q;
  logic buffer_write_q;
  logic [BANK_W-1:0] write_bank_q;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr_q;
  logic [AXIS_W-1:0] write_data_q;
  logic [BANK_ADDR_W-1:0] write_addr;
  logic buffer_write;
  logic reader_hold;

  assign buffer_write = w1_writes && !w1_stall;
  assign write_addr = {w1_page[PAGE_ADDR_W-1:0], ctx_word_q[w1_ctx][WORD_W-1:BANK_W]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write_q   <= '0;
      buffer_write_q <= 1'b0;
      write_bank_q   <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_write_q[bank] <= buffer_write && (w1_bank == BANK_W'(unsigned'(bank)));
      end
      buffer_write_q <= buffer_write;
      if (w1_valid_q) begin
        write_bank_q <= w1_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid_q) begin
      write_data_q <= w1_word;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (buffer_write && (w1_bank == BANK_W'(unsigned'(bank)))) begin
        bank_addr_q[bank] <= write_addr;
      end else begin
        bank_addr_q[bank] <= reader_addr_next[PAGE_ADDR_W+WORD_W-1:BANK_W];
      end
    end
  end

  // The reader's hold has its own registers, away from the macro pins' loads.
  assign reader_hold = buffer_write_q && (write_bank_q == reader_addr[BANK_W-1:0]);

  // BUFFER BANKS
  logic [BANKS-1:0][AXIS_W-1:0] bank_rdata;
  logic [BANK_W-1:0] read_bank_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_read;

    assign bank_read = reader_read && (reader_addr[BANK_W-1:0] == BANK_W'(unsigned'(bank)));

    jh_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(AXIS_W)
    ) u_bank (
        .clk   (clk),
        .enable(bank_write_q[bank] || bank_read),
        .write (bank_write_q[bank]),
        .addr  (bank_addr_q[bank]),
        .wdata (write_data_q),
        .rdata (bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= '0;
    end else if (reader_read) begin
      read_bank_q <= reader_addr[BANK_W-1:0];
    end
  end

  // READER
  logic [31:0] packets_sent;
  logic [31:0] bursts_dropped;

  jh_out_reader u_reader (
      .clk              (clk),
      .rst_n            (rst_n),
      .done_valid       (done_valid),
      .done_entry       (done_head),
      .done_pop         (done_pop),
      .buffer_hold      (reader_hold),
      .buffer_read      (reader_read),
      .buffer_addr      (reader_addr),
      .buffer_addr_next (reader_addr_next),
      .buffer_rdata     (bank_rdata[read_bank_q]),
      .link_read        (link_read),
      .link_addr        (link_addr),
      .link_rdata       (link_rdata),
      .page_free        (page_free),
      .page_free_num    (page_free_num),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .packets_sent     (packets_sent),
      .bursts_dropped   (bursts_dropped)
  );

  // STATUS
  always_comb begin
    out_host_status.free_pages     = 16'(free_q);
    out_host_status.packets_sent   = packets_sent;
    out_host_status.bursts_dropped = bursts_dropped;
  end

endmodule
