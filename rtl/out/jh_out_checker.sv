// Stream rules, queue bounds and page accounting of the soft-bit buffer, bound to jh_out.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_out_checker
  import jh_pkg::*;
  import jh_out_pkg::*;
#(
    parameter int NUM_PAGES = OUT_PAGES,
    localparam int BANK_ADDR_W = $clog2(NUM_PAGES * OUT_PAGE_WORDS / 4)
) (
    input logic clk,
    input logic rst_n,
    input logic m_axis_llr_tvalid,
    input logic m_axis_llr_tready,
    input logic [AXIS_W-1:0] m_axis_llr_tdata,
    input logic [AXIS_KEEP_W-1:0] m_axis_llr_tkeep,
    input logic m_axis_llr_tlast,
    input logic m_axis_llr_tuser,
    input logic done_push,
    input logic done_full,
    input logic page_free,
    input logic free_list_full,
    input logic w2_valid_q,
    input logic sweep_push_q,
    input logic w1_valid_q,
    input logic w1_active,
    input logic pool_pop,
    input logic pool_valid,
    input logic [CTX_W-1:0] w1_ctx,
    input logic [NUM_CTX-1:0][USED_W-1:0] ctx_used_q,
    input logic [NUM_CTX-1:0][USED_W-1:0] ctx_reserved_q,
    input logic [FREE_W-1:0] free_q,
    input logic plan_all_arm_valid,
    input logic out_report_valid,
    input logic [3:0] bank_write_q,
    input logic [3:0][BANK_ADDR_W-1:0] bank_addr_q,
    input logic reader_read,
    // Only the bits that address the buffer are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PAGE_W+WORD_W-1:0] reader_addr
    /* verilator lint_on UNUSEDSIGNAL */
);

  // STREAM HANDSHAKE
  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid
      && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tkeep
  ) && $stable(
      m_axis_llr_tlast
  ) && $stable(
      m_axis_llr_tuser
  ));

  // PACKET SHAPE
  // A packet is a descriptor and exactly the LLR beats it announces.
  logic in_packet_q;
  logic [LLR_COUNT_W-1:0] beats_left_q;
  /* verilator lint_off UNUSEDSIGNAL */
  jh_descriptor_t descriptor;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LLR_COUNT_W-1:0] descriptor_beats;

  assign descriptor = m_axis_llr_tdata;
  assign descriptor_beats = (descriptor.llr_count + LLR_COUNT_W'(unsigned'(LLR_PER_BEAT - 1))) >> 4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q  <= 1'b0;
      beats_left_q <= '0;
    end else if (m_axis_llr_tvalid && m_axis_llr_tready) begin
      if (m_axis_llr_tuser) begin
        in_packet_q  <= !m_axis_llr_tlast;
        beats_left_q <= descriptor_beats;
      end else begin
        in_packet_q  <= !m_axis_llr_tlast;
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  a_descriptor_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid |-> m_axis_llr_tuser == !in_packet_q);
  a_descriptor_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && m_axis_llr_tuser |-> m_axis_llr_tlast == (descriptor_beats == '0));
  a_dropped_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && m_axis_llr_tuser && descriptor.dropped |-> descriptor.llr_count == '0);
  a_data_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tuser |-> m_axis_llr_tlast == (beats_left_q == 1));
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tlast |-> m_axis_llr_tkeep == '1);

  // QUEUES AND PAGES
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> !done_full);
  a_done_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(w2_valid_q && sweep_push_q));
  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) page_free |-> !free_list_full);
  a_pool_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pool_pop |-> pool_valid);
  a_writer_context :
  assert property (@(posedge clk) disable iff (!rst_n) w1_valid_q |-> w1_active);
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_q) <= NUM_PAGES);
  a_reserve_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_all_arm_valid |-> ##OUT_RESERVE_LATENCY out_report_valid);

  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_read |-> !bank_write_q[reader_addr[1:0]]);

  // The bank address register was loaded from the reader's next address.
  a_bank_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_read |-> bank_addr_q[reader_addr[1:0]] == reader_addr[BANK_ADDR_W+1:2]);

  a_within_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_pop |-> ctx_used_q[w1_ctx] < ctx_reserved_q[w1_ctx]);

endmodule

bind jh_out jh_out_checker #(.NUM_PAGES(NUM_PAGES)) u_jh_out_checker (.*);
