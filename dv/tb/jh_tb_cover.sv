// Cover points of the top-level ports and of unit signals probed by name, counted and printed at the end of a run.
module jh_tb_cover
  import jh_pkg::*;
#(
    parameter bit UNIT_PROBES = 1'b1  // zero on a netlist, which keeps no inner names
) (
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
    input logic [     AXIS_W-1:0] rec_tdata,

    // unit probes
    input logic                               arm_valid,
    input logic    [    CTX_W-1:0]            arm_ctx,
    input jh_mod_e                            arm_modulation,
    input logic    [NUM_PIPES-1:0]            slicer_valid,
    input jh_mod_e [NUM_PIPES-1:0]            slicer_modulation,
    input logic    [NUM_PIPES-1:0]            error_valid,
    input jh_mod_e [NUM_PIPES-1:0]            error_modulation,
    input logic    [NUM_PIPES-1:0]            carrier_error_nonzero,
    input logic    [NUM_PIPES-1:0]            gain_error_nonzero,
    input logic    [NUM_LANES-1:0]            demap_valid,
    input jh_mod_e [NUM_LANES-1:0]            demap_modulation,
    input logic    [NUM_LANES-1:0]            esn0_valid,
    input logic    [NUM_LANES-1:0][CTX_W-1:0] esn0_ctx,
    input logic    [NUM_LANES-1:0]            pack_valid,
    input logic    [NUM_LANES-1:0][      2:0] pack_count,
    input logic    [NUM_LANES-1:0]            pack_full,
    input logic    [NUM_LANES-1:0]            pack_split,
    input logic                               reserve_valid,
    input logic    [    CTX_W-1:0]            reserve_ctx,
    input logic                               reserve_dropped,
    input logic                               tbg_payload,
    input jh_mod_e                            tbg_modulation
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
    COVER_WRITE_SLVERR,
    COVER_READ_SLVERR,
    COVER_ADDRESS_BEFORE_DATA,
    COVER_DATA_BEFORE_ADDRESS,
    COVER_STROBE,
    COVER_IRQ,
    COVER_GAIN_CHANGE,
    COVER_PACK_SPLIT,
    COVER_SCALARS
  } cover_e;

  // POINTS BY MODULATION
  // Each group holds one point per modulation code, QPSK to 16QAM, and the gain rows one per
  // modulation and length class.
  localparam int MODS = LOOP_GAIN_MODS;
  localparam int CLASSES = LOOP_CLASSES;
  localparam int COVER_PACKET = COVER_SCALARS;
  localparam int COVER_RESERVE = COVER_PACKET + MODS;
  localparam int COVER_SLICER = COVER_RESERVE + MODS;
  localparam int COVER_CARRIER_ERROR = COVER_SLICER + MODS;
  localparam int COVER_GAIN_ERROR = COVER_CARRIER_ERROR + MODS;
  localparam int COVER_DEMAP_LLRS = COVER_GAIN_ERROR + MODS;
  localparam int COVER_DEMAP_ESN0 = COVER_DEMAP_LLRS + MODS;
  localparam int COVER_PACK_FULL = COVER_DEMAP_ESN0 + MODS;
  localparam int COVER_TBG_PAYLOAD = COVER_PACK_FULL + MODS;
  localparam int COVER_GAIN_ROW = COVER_TBG_PAYLOAD + MODS;
  localparam int COVER_COUNT = COVER_GAIN_ROW + MODS * CLASSES;
  localparam int COVER_FIRST_UNIT = COVER_RESERVE;  // unit probes from here on, and the split

  localparam string NAMES[COVER_SCALARS] = '{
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
      "write slverr",
      "read slverr",
      "write address before data",
      "write data before address",
      "frame strobe",
      "irq asserted",
      "gain word change",
      "pack 8PSK split symbol"
  };

  localparam string MOD_NAMES[MODS] = '{"QPSK", "8PSK", "16QAM"};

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
  jh_mod_e ctx_modulation_q[NUM_CTX];  // of the last arm of each context

  assign record = jh_record_t'(rec_tdata);
  assign descriptor = jh_descriptor_t'(llr_tdata);
  assign rec_fire = rec_tvalid && rec_tready;
  assign llr_fire = llr_tvalid && llr_tready;

  initial begin
    foreach (hits[i]) hits[i] = 0;
    foreach (ctx_modulation_q[i]) ctx_modulation_q[i] = MOD_RSVD;
  end

  function automatic logic known(jh_mod_e modulation);
    return modulation != MOD_RSVD;
  endfunction

  // floor(log2(length)) less the first class, or -1 outside the table
  function automatic int row_class(logic [LEN_W-1:0] length);
    for (int b = LEN_W - 1; b >= 0; b--) begin
      if (length[b]) begin
        return (b >= LOOP_CLASS_MIN && b < LOOP_CLASS_MIN + CLASSES) ? b - LOOP_CLASS_MIN : -1;
      end
    end
    return -1;
  endfunction

  function automatic logic unit_point(int point);
    return point == COVER_PACK_SPLIT || point >= COVER_FIRST_UNIT;
  endfunction

  function automatic string point_name(int point);
    if (point < COVER_SCALARS) return NAMES[point];
    if (point < COVER_RESERVE) return {"packet ", MOD_NAMES[point-COVER_PACKET]};
    if (point < COVER_SLICER) return {"reserve ", MOD_NAMES[point-COVER_RESERVE]};
    if (point < COVER_CARRIER_ERROR) return {"loops slicer ", MOD_NAMES[point-COVER_SLICER]};
    if (point < COVER_GAIN_ERROR)
      return {"loops carrier error ", MOD_NAMES[point-COVER_CARRIER_ERROR]};
    if (point < COVER_DEMAP_LLRS) return {"loops gain error ", MOD_NAMES[point-COVER_GAIN_ERROR]};
    if (point < COVER_DEMAP_ESN0) return {"demap llrs ", MOD_NAMES[point-COVER_DEMAP_LLRS]};
    if (point < COVER_PACK_FULL) return {"demap esn0 ", MOD_NAMES[point-COVER_DEMAP_ESN0]};
    if (point < COVER_TBG_PAYLOAD) return {"pack full beat ", MOD_NAMES[point-COVER_PACK_FULL]};
    if (point < COVER_GAIN_ROW) return {"tbg payload ", MOD_NAMES[point-COVER_TBG_PAYLOAD]};
    return $sformatf(
        "gain row %s class %0d",
        MOD_NAMES[(point-COVER_GAIN_ROW)/CLASSES],
        LOOP_CLASS_MIN + (point - COVER_GAIN_ROW) % CLASSES
    );
  endfunction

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
      if (llr_fire && llr_tuser && !descriptor.dropped && known(descriptor.modulation))
        hits[COVER_PACKET+int'(descriptor.modulation)]++;

      // A packet with soft bits shows that its burst ran the loops on the gain row of its
      // modulation and length class.
      if (llr_fire && llr_tuser && !llr_tlast && !descriptor.dropped && known(
              descriptor.modulation
          ) && row_class(
              descriptor.length
          ) >= 0)
        hits[COVER_GAIN_ROW+CLASSES*int'(descriptor.modulation)+row_class(descriptor.length)]++;

      if (bvalid && bready && bresp == 2'b10) hits[COVER_WRITE_SLVERR]++;
      if (rvalid && rready && rresp == 2'b10) hits[COVER_READ_SLVERR]++;
      if (awvalid && awready && !w_taken_q && !(wvalid && wready))
        hits[COVER_ADDRESS_BEFORE_DATA]++;
      if (wvalid && wready && !aw_taken_q && !(awvalid && awready))
        hits[COVER_DATA_BEFORE_ADDRESS]++;

      if (frame_strobe) hits[COVER_STROBE]++;
      if (irq) hits[COVER_IRQ]++;
      if (amp_gain != gain_q) hits[COVER_GAIN_CHANGE]++;

      // UNIT PROBES
      if (reserve_valid && !reserve_dropped && known(ctx_modulation_q[reserve_ctx]))
        hits[COVER_RESERVE+int'(ctx_modulation_q[reserve_ctx])]++;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (slicer_valid[p] && known(slicer_modulation[p]))
          hits[COVER_SLICER+int'(slicer_modulation[p])]++;
        if (error_valid[p] && carrier_error_nonzero[p] && known(error_modulation[p]))
          hits[COVER_CARRIER_ERROR+int'(error_modulation[p])]++;
        if (error_valid[p] && gain_error_nonzero[p] && known(error_modulation[p]))
          hits[COVER_GAIN_ERROR+int'(error_modulation[p])]++;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (demap_valid[l] && known(demap_modulation[l]))
          hits[COVER_DEMAP_LLRS+int'(demap_modulation[l])]++;
        if (esn0_valid[l] && known(ctx_modulation_q[esn0_ctx[l]]))
          hits[COVER_DEMAP_ESN0+int'(ctx_modulation_q[esn0_ctx[l]])]++;
        // a group's LLR count is the bits per symbol of its burst
        for (int m = 0; m < MODS; m++) begin
          if (pack_valid[l] && pack_full[l] && pack_count[l] == bits_per_symbol(jh_mod_e'(m)))
            hits[COVER_PACK_FULL+m]++;
        end
        if (pack_valid[l] && pack_split[l]) hits[COVER_PACK_SPLIT]++;
      end
      if (tbg_payload && known(tbg_modulation)) hits[COVER_TBG_PAYLOAD+int'(tbg_modulation)]++;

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
      if (arm_valid) ctx_modulation_q[arm_ctx] <= arm_modulation;
    end
  end

  // REPORT
  // A netlist run prints the port-level points alone, because it has no unit probes to count.
  function automatic void report();
    int unsigned covered = 0;
    int unsigned printed = 0;
    foreach (hits[i]) begin
      string name;
      if (!UNIT_PROBES && unit_point(i)) continue;
      name = point_name(i);
      while (name.len() < 28) name = {name, " "};
      $display("cover %s %0d", name, hits[i]);
      printed++;
      if (hits[i] != 0) covered++;
    end
    $display("cover points hit: %0d of %0d", covered, printed);
  endfunction

endmodule
