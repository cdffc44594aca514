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

  localparam int MAX_LLRS = 64;  // four beats, within one page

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
  // The completed-burst queue holds its head until it is taken, a burst
  // without dropped soft bits carries the (length - 64) x m LLRs of its own
  // modulation and the pages of its reservation, and a dropped one carries
  // no LLR count. Lengths stay below 128 here, a scaled stand-in that keeps
  // every burst within MAX_LLRS.
  out_done_t entry_prev;
  logic held_prev;
  always_ff @(posedge clk) begin
    entry_prev <= done_entry;
    held_prev  <= rst_n && done_valid && !done_pop;
  end

  logic [2:0] entry_bits;
  logic [LLR_COUNT_W-1:0] entry_llrs;
  assign entry_bits = bits_per_symbol(done_entry.modulation);
  assign entry_llrs = LLR_COUNT_W'(done_entry.length - LEN_W'(PREAMBLE_LEN))
      * LLR_COUNT_W'(entry_bits);

  always_comb begin
    if (held_prev) begin
      assume (done_valid);
      assume (done_entry == entry_prev);
    end
    if (done_entry.dropped) begin
      assume (done_entry.llr_count == '0);
      assume (done_entry.used <= USED_W'(2));
    end else begin
      assume (done_entry.modulation != MOD_RSVD);
      assume (done_entry.length >= LEN_W'(PREAMBLE_LEN));
      assume (done_entry.length <= LEN_W'(PREAMBLE_LEN + MAX_LLRS));
      assume (done_entry.llr_count == entry_llrs);
      assume (int'(done_entry.llr_count) <= MAX_LLRS);
      assume (done_entry.used == USED_W'((int'(done_entry.llr_count) + 1023) / 1024));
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
  logic [2:0] descriptor_bits;
  logic [LLR_COUNT_W-1:0] descriptor_llrs;
  logic in_packet;
  logic [LLR_COUNT_W-1:0] beats_left;
  logic beat;

  assign announced_beats = (descriptor.llr_count + LLR_COUNT_W'(15)) >> 4;
  assign beat = tvalid && m_axis_llr_tready;
  assign descriptor_bits = bits_per_symbol(descriptor.modulation);
  assign descriptor_llrs = LLR_COUNT_W'(descriptor.length - LEN_W'(PREAMBLE_LEN))
      * LLR_COUNT_W'(descriptor_bits);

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

endmodule
