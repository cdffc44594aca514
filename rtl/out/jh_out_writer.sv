// Per-context writer: the context table, each word's page, completion and the datapath reset sweep.
module jh_out_writer
  import jh_pkg::*;
  import jh_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dp_hold,

    input logic       reserve_writer_valid,
    input out_grant_t reserve_writer_grant,

    // Broadcast outcomes, of which the writer takes the context and the decision.
    input logic [NUM_PIPES-1:0] sob_all_outcome_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_outcome_t [NUM_PIPES-1:0] sob_all_outcome,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      lanes_writer_valid,
    input  out_beat_t lanes_writer_beat,
    output logic      writer_lanes_advance,

    input  logic                    store_writer_pool_valid,
    input  logic       [PAGE_W-1:0] store_writer_pool_page,
    output out_write_t              writer_store_write,

    output out_return_t writer_reserve_return,

    output logic                   writer_done_read,
    output logic       [CTX_W-1:0] writer_done_read_ctx,
    output logic                   writer_done_push,
    output out_burst_t             writer_done_burst
);

  localparam int SWEEP_DELAY = 3;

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

  // MISSES RETURN THEIR RESERVATION
  logic [NUM_PIPES-1:0][USED_W-1:0] miss_pages_q;
  logic [NUM_PIPES-1:0] miss_now;
  logic [NUM_PIPES-1:0] detect_now;

  // The outcome fields are read only under the gated valid.
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      miss_now[p]   = sob_all_outcome_valid[p] && !dp_hold && !sob_all_outcome[p].detected;
      detect_now[p] = sob_all_outcome_valid[p] && !dp_hold && sob_all_outcome[p].detected;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_pages_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        miss_pages_q[p] <= (miss_now[p] && ctx_active_q[sob_all_outcome[p].ctx])
            ? ctx_reserved_q[sob_all_outcome[p].ctx] : '0;
      end
    end
  end

  // WRITER STAGE 1: PAGE AND ADDRESS
  // The word's valid comes from a flop on the datapath reset and is gated by the hold bit, so
  // the pool pop, the context table and the completion all drop the word in the cycle the
  // datapath reset is requested. Its fields come from flops without a reset.
  logic w1_valid;
  logic [CTX_W-1:0] w1_ctx;
  logic w1_active;
  logic w1_writes;
  logic w1_need_page;
  logic [PAGE_W-1:0] w1_page;
  logic w1_stall;
  logic w1_done;
  logic pool_pop;
  logic [USED_W-1:0] w1_used_next;
  logic [PAGE_W-1:0] w1_head_next;
  logic [LLR_COUNT_W-1:0] w1_count_next;

  assign w1_valid = lanes_writer_valid && !dp_hold;
  assign w1_ctx = lanes_writer_beat.ctx;
  assign w1_active = ctx_active_q[w1_ctx];
  assign w1_writes = w1_valid && w1_active && !ctx_dropped_q[w1_ctx]
      && (lanes_writer_beat.count != '0);
  assign w1_need_page = ctx_word_q[w1_ctx] == '0;
  assign w1_page = w1_need_page ? store_writer_pool_page : ctx_cur_q[w1_ctx];

  assign w1_stall = w1_writes && w1_need_page && !store_writer_pool_valid;
  assign writer_lanes_advance = w1_valid && !w1_stall;
  assign w1_done = writer_lanes_advance && w1_active && lanes_writer_beat.last;
  assign pool_pop = w1_writes && w1_need_page && !w1_stall;

  assign w1_used_next = ctx_used_q[w1_ctx] + USED_W'(pool_pop);
  assign w1_head_next = (pool_pop && ctx_used_q[w1_ctx] == '0)
      ? store_writer_pool_page : ctx_head_q[w1_ctx];
  assign w1_count_next = ctx_count_q[w1_ctx]
      + (w1_writes ? LLR_COUNT_W'(lanes_writer_beat.count) : '0);

  always_comb begin
    writer_store_write.valid     = w1_valid;
    writer_store_write.write     = w1_writes && !w1_stall;
    writer_store_write.take      = pool_pop;
    writer_store_write.link      = pool_pop && ctx_used_q[w1_ctx] != '0;
    writer_store_write.page      = w1_page;
    writer_store_write.last_page = ctx_cur_q[w1_ctx];
    writer_store_write.word      = ctx_word_q[w1_ctx];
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
  logic [USED_W-1:0] done_return_q;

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
  logic [USED_W-1:0] sweep_return_q;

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
          if (!dp_hold) begin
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
    end else if (reserve_writer_valid) begin
      sweep_stale_q[reserve_writer_grant.ctx] <= 1'b0;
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
        if (reserve_writer_valid && reserve_writer_grant.ctx == CTX_W'(unsigned'(c))) begin
          ctx_active_q[c]   <= 1'b1;
          ctx_detected_q[c] <= 1'b0;
          ctx_dropped_q[c]  <= !reserve_writer_grant.ok;
          ctx_reserved_q[c] <= reserve_writer_grant.ok ? reserve_writer_grant.need : '0;
          ctx_used_q[c]     <= '0;
          ctx_word_q[c]     <= '0;
          ctx_count_q[c]    <= '0;
        end else if (sweep_hit && sweep_ctx_q == CTX_W'(unsigned'(c))) begin
          ctx_active_q[c] <= 1'b0;
        end else if (writer_lanes_advance && w1_ctx == CTX_W'(unsigned'(c)) && w1_active) begin
          if (w1_writes) begin
            ctx_word_q[c]  <= ctx_word_q[c] + 1'b1;
            ctx_count_q[c] <= w1_count_next;
            ctx_used_q[c]  <= w1_used_next;
            ctx_head_q[c]  <= w1_head_next;
            ctx_cur_q[c]   <= w1_page;
          end
          if (lanes_writer_beat.last) begin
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

  // COMPLETED BURSTS
  // The plan fields are read in the cycle a burst completes or is swept, and
  // join the burst fields as the entry is pushed.
  assign writer_done_read = (sweep_state_q == SWEEP_RUN) ? sweep_hit : w1_done;
  assign writer_done_read_ctx = (sweep_state_q == SWEEP_RUN) ? sweep_ctx_q : w1_ctx;

  always_comb begin
    writer_done_push = w2_valid_q || sweep_push_q;
    if (w2_valid_q) begin
      writer_done_burst.ctx       = w2_ctx_q;
      writer_done_burst.head      = w2_head_q;
      writer_done_burst.used      = w2_used_q;
      writer_done_burst.llr_count = w2_count_q;
      writer_done_burst.dropped   = w2_dropped_q;
    end else begin
      writer_done_burst.ctx       = sweep_push_ctx_q;
      writer_done_burst.head      = sweep_push_head_q;
      writer_done_burst.used      = sweep_push_used_q;
      writer_done_burst.llr_count = '0;
      writer_done_burst.dropped   = 1'b1;
    end
  end

  // RETURNED PAGES
  always_comb begin
    writer_reserve_return.miss  = miss_pages_q;
    writer_reserve_return.done  = done_return_q;
    writer_reserve_return.sweep = sweep_return_q;
  end

endmodule
