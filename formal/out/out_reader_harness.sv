// Proof harness: every burst handed to the reader leaves whole, or as a dropped descriptor alone.
module out_reader_harness
  import jh_pkg::*;
  import jh_out_pkg::*;
(
    input logic clk,
    input logic done_valid,
    input out_done_t done_entry,
    input logic buffer_hold,
    input logic [AXIS_W-1:0] buffer_rdata,
    input logic [PAGE_W-1:0] link_rdata,
    input logic m_axis_llr_tready
);

  localparam int MAX_LEN = 4096;
  localparam int PAGE_LLRS = OUT_PAGE_WORDS * AXIS_KEEP_W;
  localparam int PAGE_SHIFT = $clog2(PAGE_LLRS);
  localparam int MAX_PAGES = 16;  // 4,096 symbols of 16QAM

  // (length - 64) x m as shifts and an add, which the solvers take far more easily than a product
  function automatic logic [LLR_COUNT_W-1:0] llrs_of(logic [LEN_W-1:0] length, jh_mod_e modulation);
    logic [LLR_COUNT_W-1:0] symbols;
    symbols = LLR_COUNT_W'(length - LEN_W'(PREAMBLE_LEN));
    case (modulation)
      MOD_QPSK:  return symbols << 1;
      MOD_8PSK:  return (symbols << 1) + symbols;
      MOD_16QAM: return symbols << 2;
      default:   return '0;
    endcase
  endfunction

  // RESET FOR THE FIRST CYCLE
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic done_pop;
  logic buffer_read;
  logic [PAGE_W+WORD_W-1:0] buffer_addr;
  logic link_read;
  logic [PAGE_W-1:0] link_addr;
  logic page_free;
  logic [PAGE_W-1:0] page_free_num;
  logic tvalid;
  logic [AXIS_W-1:0] tdata;
  logic [AXIS_KEEP_W-1:0] tkeep;
  logic tlast;
  logic tuser;
  logic [31:0] packets_sent;
  logic [31:0] bursts_dropped;

  jh_out_reader u_reader (
      .clk              (clk),
      .rst_n            (rst_n),
      .done_valid       (done_valid),
      .done_entry       (done_entry),
      .done_pop         (done_pop),
      .buffer_hold      (buffer_hold),
      .buffer_read      (buffer_read),
      .buffer_addr      (buffer_addr),
      .buffer_rdata     (buffer_rdata),
      .link_read        (link_read),
      .link_addr        (link_addr),
      .link_rdata       (link_rdata),
      .page_free        (page_free),
      .page_free_num    (page_free_num),
      .m_axis_llr_tvalid(tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (tdata),
      .m_axis_llr_tkeep (tkeep),
      .m_axis_llr_tlast (tlast),
      .m_axis_llr_tuser (tuser),
      .packets_sent     (packets_sent),
      .bursts_dropped   (bursts_dropped)
  );

  // INPUT RULES
  // The completed-burst queue holds its head until it is taken. A burst
  // without dropped soft bits carries the (length - 64) x m LLRs of its own
  // modulation and every page of its reservation, and a dropped one carries
  // no LLR count and at most the largest reservation. Lengths run from the
  // preamble alone up to 4,096, which holds the plan's 128 to 4,096.
  out_done_t entry_prev;
  logic held_prev;
  always_ff @(posedge clk) begin
    entry_prev <= done_entry;
    held_prev  <= rst_n && done_valid && !done_pop;
  end

  logic [LLR_COUNT_W-1:0] entry_llrs;
  logic [USED_W-1:0] entry_pages;
  assign entry_llrs = llrs_of(done_entry.length, done_entry.modulation);
  assign entry_pages = USED_W'(({1'b0, entry_llrs} + (LLR_COUNT_W + 1)'(PAGE_LLRS - 1)) >> PAGE_SHIFT);

  always_comb begin
    if (held_prev) begin
      assume (done_valid);
      assume (done_entry == entry_prev);
    end
    if (done_entry.dropped) begin
      assume (done_entry.llr_count == '0);
      assume (done_entry.used <= USED_W'(MAX_PAGES));
    end else begin
      assume (done_entry.modulation != MOD_RSVD);
      assume (done_entry.length >= LEN_W'(PREAMBLE_LEN));
      assume (done_entry.length <= LEN_W'(MAX_LEN));
      assume (done_entry.llr_count == entry_llrs);
      assume (done_entry.used == entry_pages);
    end
  end

  // STREAM STABILITY
  // LLR payload bits are left out of the proof, which concerns the shape of
  // packets; the descriptor's count and flag are kept.
  jh_descriptor_t descriptor;
  logic stall_prev;
  logic [LLR_COUNT_W-1:0] count_prev;
  logic dropped_prev;
  logic [AXIS_KEEP_W-1:0] tkeep_prev;
  logic tlast_prev;
  logic tuser_prev;
  assign descriptor = tdata;
  always_ff @(posedge clk) begin
    stall_prev   <= rst_n && tvalid && !m_axis_llr_tready;
    count_prev   <= descriptor.llr_count;
    dropped_prev <= descriptor.dropped;
    tkeep_prev   <= tkeep;
    tlast_prev   <= tlast;
    tuser_prev   <= tuser;
  end

  always_comb begin
    if (rst_n && stall_prev) begin
      assert (tvalid);
      assert (tkeep == tkeep_prev && tlast == tlast_prev && tuser == tuser_prev);
      if (tuser) assert (descriptor.llr_count == count_prev && descriptor.dropped == dropped_prev);
    end
  end

  // PACKETS
  // The beats after a descriptor are exactly the ones it announces, and a
  // descriptor announces the LLRs of its own length and modulation.
  logic [LLR_COUNT_W-1:0] announced_beats;
  logic [LLR_COUNT_W-1:0] descriptor_llrs;
  logic in_packet;
  logic [LLR_COUNT_W-1:0] beats_left;
  logic beat;

  assign announced_beats = (descriptor.llr_count + LLR_COUNT_W'(15)) >> 4;
  assign beat = tvalid && m_axis_llr_tready;
  assign descriptor_llrs = llrs_of(descriptor.length, descriptor.modulation);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      beats_left <= '0;
    end else begin
      if (beat) begin
        in_packet  <= !tlast;
        beats_left <= tuser ? announced_beats : beats_left - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && tvalid) begin
      assert (tuser == !in_packet);
      if (tuser) begin
        assert (tlast == (announced_beats == '0));
        if (descriptor.dropped) begin
          assert (descriptor.llr_count == '0);
        end else begin
          assert (descriptor.llr_count == descriptor_llrs);
        end
      end else begin
        assert (beats_left != '0);
        assert (tlast == (beats_left == LLR_COUNT_W'(1)));
        if (!tlast) assert (tkeep == '1);
      end
    end
  end

  // QUEUE INVARIANT
  // The beats waiting in the reader's output queue, the word in flight and the
  // words still to be read continue the stream at the port under the same
  // rules, which makes the properties above inductive for bursts of up to
  // 1,008 beats.
  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic [AXIS_KEEP_W-1:0] keep;
    logic last;
    logic user;
  } queued_t;

  localparam int QUEUE_DEPTH = 4;
  localparam logic [1:0] READ_IDLE = 2'd0;  // the reader's state codes
  localparam logic [1:0] READ_DATA = 2'd1;

  queued_t queued[QUEUE_DEPTH];
  queued_t queued_beat;
  jh_descriptor_t queued_descriptor;
  logic [LLR_COUNT_W-1:0] queued_llrs;
  logic [LLR_COUNT_W-1:0] owed;
  logic open;
  logic stream_ok;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) queued[i] = u_reader.out_mem_q[i];

    open = in_packet;
    owed = beats_left;
    stream_ok = open || beats_left == '0;
    queued_beat = '0;
    queued_descriptor = '0;
    queued_llrs = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < int'(u_reader.out_count_q)) begin
        queued_beat = queued[u_reader.out_rd_q+2'(i)];
        if (open) begin
          stream_ok &= !queued_beat.user && owed != '0;
          stream_ok &= queued_beat.last == (owed == LLR_COUNT_W'(1));
          stream_ok &= queued_beat.last || queued_beat.keep == '1;
          owed = owed - 1'b1;
        end else begin
          queued_descriptor = queued_beat.data[$bits(jh_descriptor_t)-1:0];
          queued_llrs = llrs_of(queued_descriptor.length, queued_descriptor.modulation);
          owed = (queued_descriptor.llr_count + LLR_COUNT_W'(15)) >> 4;
          stream_ok &= queued_beat.user && queued_beat.last == (owed == '0);
          stream_ok &= queued_descriptor.dropped ? queued_descriptor.llr_count == '0
              : queued_descriptor.llr_count == queued_llrs;
        end
        open = !queued_beat.last;
      end
    end

    if (u_reader.inflight_q) begin
      stream_ok &= open && owed != '0;
      stream_ok &= u_reader.inflight_last_q == (owed == LLR_COUNT_W'(1));
      stream_ok &= u_reader.inflight_last_q || u_reader.inflight_keep_q == '1;
      stream_ok &= u_reader.state_q == (u_reader.inflight_last_q ? READ_IDLE : READ_DATA);
      owed = owed - 1'b1;
      open = !u_reader.inflight_last_q;
    end

    if (u_reader.state_q == READ_DATA) begin
      stream_ok &= open && LLR_COUNT_W'(u_reader.words_left_q) == owed && owed != '0;
    end else begin
      stream_ok &= !open;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (int'(u_reader.out_count_q) + int'(u_reader.inflight_q) <= QUEUE_DEPTH);
      assert (u_reader.out_wr_q == u_reader.out_rd_q + u_reader.out_count_q[1:0]);
      assert (stream_ok);
    end
  end

  // LONG BURSTS REACHED
  always_comb begin
    if (rst_n && tvalid) begin
      cover (tuser && !descriptor.dropped && descriptor.modulation == MOD_16QAM
          && descriptor.length == LEN_W'(MAX_LEN));
      cover (tuser && !descriptor.dropped && descriptor.modulation == MOD_8PSK
          && descriptor.llr_count > LLR_COUNT_W'(PAGE_LLRS));
      cover (tuser && !descriptor.dropped && descriptor.modulation == MOD_QPSK
          && descriptor.llr_count > LLR_COUNT_W'(PAGE_LLRS));
      cover (tuser && descriptor.dropped && u_reader.pages_left_q == USED_W'(MAX_PAGES));
      cover (!tuser && beats_left == LLR_COUNT_W'(1000));
    end
  end

endmodule
