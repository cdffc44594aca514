// Cover points of the top-level ports, counted and printed at the end of a run.
module jh_tb_cover
  import jh_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   frame_strobe,
    input logic [     GAIN_W-1:0] amp_gain,
    input logic                   irq,
    input logic                   awvalid,
    input logic                   awready,
    input logic                   wvalid,
    input logic                   wready,
    input logic                   bvalid,
    input logic                   bready,
    input logic [            1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic                   rvalid,
    input logic                   rready,
    input logic [            1:0] rresp,
    input logic                   llr_tvalid,
    input logic                   llr_tready,
    input logic [     AXIS_W-1:0] llr_tdata,
    input logic [AXIS_KEEP_W-1:0] llr_tkeep,
    input logic                   llr_tlast,
    input logic                   llr_tuser,
    input logic                   rec_tvalid,
    input logic                   rec_tready,
    input logic [     AXIS_W-1:0] rec_tdata
);

  typedef enum int {
    COVER_DETECTED,
    COVER_MISSED,
    COVER_INVALID,
    COVER_LATE,
    COVER_NO_CONTEXT,
    COVER_FRAME_ENDED,
    COVER_ABORTED,
    COVER_RECORD_DROPPED,
    COVER_RECORDS_BACK_TO_BACK,
    COVER_RECORD_STALLED,
    COVER_PACKET_DESCRIPTOR_ONLY,
    COVER_PACKET_PARTIAL_LAST,
    COVER_PACKET_FULL_LAST,
    COVER_PACKET_STALLED_INSIDE,
    COVER_PACKETS_BACK_TO_BACK,
    COVER_PACKET_8PSK,
    COVER_PACKET_16QAM,
    COVER_WRITE_SLVERR,
    COVER_READ_SLVERR,
    COVER_ADDRESS_BEFORE_DATA,
    COVER_DATA_BEFORE_ADDRESS,
    COVER_STROBE,
    COVER_IRQ,
    COVER_GAIN_CHANGE,
    COVER_COUNT
  } cover_e;

  localparam string NAMES[COVER_COUNT] = '{
      "record detected",
      "record missed",
      "record invalid",
      "record late",
      "record no free context",
      "record frame ended",
      "record aborted",
      "record dropped",
      "records back to back",
      "record stalled",
      "packet descriptor only",
      "packet partial last beat",
      "packet full last beat",
      "packet stalled inside",
      "packets back to back",
      "packet 8PSK",
      "packet 16QAM",
      "write slverr",
      "read slverr",
      "write address before data",
      "write data before address",
      "frame strobe",
      "irq asserted",
      "gain word change"
  };

  int unsigned hits[COVER_COUNT];
  jh_record_t record;
  jh_descriptor_t descriptor;
  logic rec_fire;
  logic llr_fire;
  logic rec_fire_q;
  logic llr_last_fire_q;
  logic in_packet_q;
  logic aw_taken_q;
  logic w_taken_q;
  logic [GAIN_W-1:0] gain_q;

  assign record = jh_record_t'(rec_tdata);
  assign descriptor = jh_descriptor_t'(llr_tdata);
  assign rec_fire = rec_tvalid && rec_tready;
  assign llr_fire = llr_tvalid && llr_tready;

  initial foreach (hits[i]) hits[i] = 0;

  // COUNTING
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_fire_q <= 1'b0;
      llr_last_fire_q <= 1'b0;
      in_packet_q <= 1'b0;
      aw_taken_q <= 1'b0;
      w_taken_q <= 1'b0;
      gain_q <= amp_gain;
    end else begin
      if (rec_fire) begin
        if (record.status <= STATUS_ABORTED) hits[int'(record.status)]++;
        if (record.dropped) hits[COVER_RECORD_DROPPED]++;
        if (rec_fire_q) hits[COVER_RECORDS_BACK_TO_BACK]++;
      end
      if (rec_tvalid && !rec_tready) hits[COVER_RECORD_STALLED]++;

      if (llr_fire && llr_tlast && llr_tuser) hits[COVER_PACKET_DESCRIPTOR_ONLY]++;
      if (llr_fire && llr_tlast && !llr_tuser && llr_tkeep != '1) hits[COVER_PACKET_PARTIAL_LAST]++;
      if (llr_fire && llr_tlast && !llr_tuser && llr_tkeep == '1) hits[COVER_PACKET_FULL_LAST]++;
      if (llr_tvalid && !llr_tready && in_packet_q) hits[COVER_PACKET_STALLED_INSIDE]++;
      if (llr_fire && llr_tuser && llr_last_fire_q) hits[COVER_PACKETS_BACK_TO_BACK]++;
      if (llr_fire && llr_tuser && !descriptor.dropped && descriptor.modulation == MOD_8PSK)
        hits[COVER_PACKET_8PSK]++;
      if (llr_fire && llr_tuser && !descriptor.dropped && descriptor.modulation == MOD_16QAM)
        hits[COVER_PACKET_16QAM]++;

      if (bvalid && bready && bresp == 2'b10) hits[COVER_WRITE_SLVERR]++;
      if (rvalid && rready && rresp == 2'b10) hits[COVER_READ_SLVERR]++;
      if (awvalid && awready && !w_taken_q && !(wvalid && wready))
        hits[COVER_ADDRESS_BEFORE_DATA]++;
      if (wvalid && wready && !aw_taken_q && !(awvalid && awready))
        hits[COVER_DATA_BEFORE_ADDRESS]++;

      if (frame_strobe) hits[COVER_STROBE]++;
      if (irq) hits[COVER_IRQ]++;
      if (amp_gain != gain_q) hits[COVER_GAIN_CHANGE]++;

      rec_fire_q <= rec_fire;
      llr_last_fire_q <= llr_fire && llr_tlast;
      if (llr_fire) in_packet_q <= !llr_tlast;
      if (bvalid && bready) begin
        aw_taken_q <= 1'b0;
        w_taken_q  <= 1'b0;
      end else begin
        if (awvalid && awready) aw_taken_q <= 1'b1;
        if (wvalid && wready) w_taken_q <= 1'b1;
      end
      gain_q <= amp_gain;
    end
  end

  // REPORT
  function automatic void report();
    int unsigned covered = 0;
    foreach (hits[i]) begin
      string name = NAMES[i];
      while (name.len() < 28) name = {name, " "};
      $display("cover %s %0d", name, hits[i]);
      if (hits[i] != 0) covered++;
    end
    $display("cover points hit: %0d of %0d", covered, COVER_COUNT);
  endfunction

endmodule
