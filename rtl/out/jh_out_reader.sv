// Reads completed bursts from the soft-bit buffer and sends them as stream packets.
module jh_out_reader
  import jh_pkg::*;
  import jh_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMPLETED BURSTS
    input  logic      done_valid,
    input  out_done_t done_entry,
    output logic      done_pop,

    // BUFFER AND LINK READS
    input  logic                     buffer_hold,
    output logic                     buffer_read,
    output logic [PAGE_W+WORD_W-1:0] buffer_addr,
    output logic [PAGE_W+WORD_W-1:0] buffer_addr_next,
    input  logic [       AXIS_W-1:0] buffer_rdata,
    output logic                     link_read,
    output logic [       PAGE_W-1:0] link_addr,
    input  logic [       PAGE_W-1:0] link_rdata,

    // FREED PAGES
    output logic              page_free,
    output logic [PAGE_W-1:0] page_free_num,

    // SOFT-BIT STREAM
    output logic                   m_axis_llr_tvalid,
    input  logic                   m_axis_llr_tready,
    output logic [     AXIS_W-1:0] m_axis_llr_tdata,
    output logic [AXIS_KEEP_W-1:0] m_axis_llr_tkeep,
    output logic                   m_axis_llr_tlast,
    output logic                   m_axis_llr_tuser,

    output logic [31:0] packets_sent,
    output logic [31:0] bursts_dropped
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_PTR_W = 2;
  localparam int WORDS_W = LLR_COUNT_W - 4 + 1;
  localparam int PAGE_WORDS = 1 << WORD_W;

  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic [AXIS_KEEP_W-1:0] keep;
    logic last;
    logic user;
  } beat_t;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_DATA,
    READ_FREE,
    READ_LINK
  } read_state_e;

  // OUTPUT QUEUE
  beat_t out_mem_q[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_wr_q;
  logic [OUT_PTR_W-1:0] out_rd_q;
  logic [OUT_PTR_W:0] out_count_q;
  logic out_push;
  beat_t out_push_beat;
  logic out_pop;
  beat_t out_head;

  assign out_head = out_mem_q[out_rd_q];
  assign m_axis_llr_tvalid = out_count_q != '0;
  assign m_axis_llr_tdata = out_head.data;
  assign m_axis_llr_tkeep = out_head.keep;
  // The queue's words are not reset, so the framing flags read zero while no beat is offered.
  assign m_axis_llr_tlast = m_axis_llr_tvalid && out_head.last;
  assign m_axis_llr_tuser = m_axis_llr_tvalid && out_head.user;
  assign out_pop = m_axis_llr_tvalid && m_axis_llr_tready;

  // READ STATE
  read_state_e state_q;
  logic [PAGE_W-1:0] page_q;
  logic [WORD_W-1:0] word_q;
  logic [WORDS_W-1:0] words_left_q;
  logic [USED_W-1:0] pages_left_q;
  logic [PAGE_W-1:0] next_page_q;
  logic link_pending_q;
  logic [AXIS_KEEP_W-1:0] last_keep_q;
  logic inflight_q;  // buffer word arriving this cycle
  logic inflight_last_q;
  logic [AXIS_KEEP_W-1:0] inflight_keep_q;

  // A new read is issued only when the queue has room for it and for the
  // word already on its way.
  logic room;
  assign room = int'(out_count_q) + int'(inflight_q) < OUT_DEPTH;

  // DESCRIPTOR OF THE NEXT BURST
  jh_descriptor_t descriptor;
  logic [WORDS_W-1:0] entry_words;
  logic [AXIS_KEEP_W-1:0] entry_last_keep;
  logic entry_has_data;

  always_comb begin
    descriptor            = '0;
    descriptor.frame      = done_entry.frame;
    descriptor.index      = done_entry.index;
    descriptor.ctx        = done_entry.ctx;
    descriptor.bin        = done_entry.bin;
    descriptor.rate       = done_entry.rate;
    descriptor.modulation = done_entry.modulation;
    descriptor.length     = done_entry.length;
    descriptor.llr_count  = done_entry.dropped ? '0 : done_entry.llr_count;
    descriptor.dropped    = done_entry.dropped;
    descriptor.tick       = done_entry.tick;
  end

  assign entry_has_data = !done_entry.dropped && (done_entry.llr_count != '0);
  assign entry_words = WORDS_W'(done_entry.llr_count[LLR_COUNT_W-1:4])
      + WORDS_W'(done_entry.llr_count[3:0] != '0);

  always_comb begin
    entry_last_keep = '1;
    if (done_entry.llr_count[3:0] != '0) begin
      entry_last_keep = AXIS_KEEP_W'((17'd1 << done_entry.llr_count[3:0]) - 17'd1);
    end
  end

  // STATE MACHINE
  logic take_entry;
  logic issue_read;
  logic last_word;
  logic page_end;

  assign take_entry = (state_q == READ_IDLE) && done_valid && room && !inflight_q;
  assign done_pop = take_entry;
  assign issue_read = (state_q == READ_DATA) && room && !buffer_hold;
  assign last_word = words_left_q == WORDS_W'(unsigned'(1));
  assign page_end = word_q == WORD_W'(unsigned'(PAGE_WORDS - 1));

  assign buffer_read = issue_read;
  assign buffer_addr = {page_q, word_q};

  // NEXT BUFFER ADDRESS
  // The address is also given a cycle ahead, so the buffer banks can take it from registers.
  logic [PAGE_W-1:0] page_next;
  logic [WORD_W-1:0] word_next;

  always_comb begin
    page_next = page_q;
    word_next = word_q;
    if (take_entry) begin
      page_next = done_entry.head;
      word_next = '0;
    end else if (issue_read) begin
      word_next = word_q + 1'b1;
      if (!last_word && page_end) begin
        page_next = next_page_q;
      end
    end else if (state_q == READ_LINK) begin
      page_next = link_rdata;
    end
  end

  assign buffer_addr_next = {page_next, word_next};

  always_comb begin
    link_read = 1'b0;
    link_addr = page_q;
    if (take_entry && entry_has_data) begin
      link_read = 1'b1;
      link_addr = done_entry.head;
    end else if (issue_read && page_end && !last_word) begin
      link_read = 1'b1;
      link_addr = next_page_q;
    end else if (state_q == READ_FREE && pages_left_q != USED_W'(unsigned'(1))) begin
      link_read = 1'b1;
      link_addr = page_q;
    end
  end

  always_comb begin
    page_free = 1'b0;
    page_free_num = page_q;
    if (issue_read && (last_word || page_end)) begin
      page_free = 1'b1;
    end else if (state_q == READ_FREE) begin
      page_free = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= READ_IDLE;
      page_q          <= '0;
      word_q          <= '0;
      words_left_q    <= '0;
      pages_left_q    <= '0;
      next_page_q     <= '0;
      link_pending_q  <= 1'b0;
      last_keep_q     <= '0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
      inflight_keep_q <= '0;
    end else begin
      link_pending_q <= link_read;
      if (link_pending_q) begin
        next_page_q <= link_rdata;
      end
      inflight_q      <= issue_read;
      inflight_last_q <= last_word;
      inflight_keep_q <= last_word ? last_keep_q : '1;
      page_q          <= page_next;
      word_q          <= word_next;

      case (state_q)
        READ_IDLE: begin
          if (take_entry) begin
            words_left_q <= entry_words;
            pages_left_q <= done_entry.used;
            last_keep_q  <= entry_last_keep;
            if (entry_has_data) begin
              state_q <= READ_DATA;
            end else if (done_entry.dropped && done_entry.used != '0) begin
              state_q <= READ_FREE;
            end
          end
        end
        READ_DATA: begin
          if (issue_read) begin
            words_left_q <= words_left_q - 1'b1;
            if (last_word) begin
              state_q <= READ_IDLE;
            end
          end
        end
        READ_FREE: begin
          pages_left_q <= pages_left_q - 1'b1;
          state_q <= (pages_left_q == USED_W'(unsigned'(1))) ? READ_IDLE : READ_LINK;
        end
        READ_LINK: begin
          state_q <= READ_FREE;
        end
        default: state_q <= READ_IDLE;
      endcase
    end
  end

  // OUTPUT QUEUE UPDATE
  always_comb begin
    out_push = 1'b0;
    out_push_beat = '0;
    if (inflight_q) begin
      out_push           = 1'b1;
      out_push_beat.data = buffer_rdata;
      out_push_beat.keep = inflight_keep_q;
      out_push_beat.last = inflight_last_q;
    end else if (take_entry) begin
      out_push           = 1'b1;
      out_push_beat.data = AXIS_W'(descriptor);
      out_push_beat.keep = '1;
      out_push_beat.last = !entry_has_data;
      out_push_beat.user = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_mem_q[out_wr_q] <= out_push_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_q       <= '0;
      out_rd_q       <= '0;
      out_count_q    <= '0;
      packets_sent   <= '0;
      bursts_dropped <= '0;
    end else begin
      out_wr_q    <= out_wr_q + OUT_PTR_W'(out_push);
      out_rd_q    <= out_rd_q + OUT_PTR_W'(out_pop);
      out_count_q <= out_count_q + (OUT_PTR_W + 1)'(out_push) - (OUT_PTR_W + 1)'(out_pop);
      if (out_pop && out_head.last) begin
        packets_sent <= packets_sent + 1'b1;
      end
      if (out_pop && out_head.user && out_head.data[32]) begin
        bursts_dropped <= bursts_dropped + 1'b1;
      end
    end
  end

endmodule
