// Stream rules and packet shape of the soft-bit buffer, bound to jh_out.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_out_checker
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic m_axis_llr_tvalid,
    input logic m_axis_llr_tready,
    input logic [AXIS_W-1:0] m_axis_llr_tdata,
    input logic [AXIS_KEEP_W-1:0] m_axis_llr_tkeep,
    input logic m_axis_llr_tlast,
    input logic m_axis_llr_tuser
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

endmodule

bind jh_out jh_out_checker u_jh_out_checker (.*);
