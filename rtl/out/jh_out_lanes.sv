// Lane packers and the round-robin pick of the word offered to the writer.
module jh_out_lanes
  import jh_pkg::*;
  import jh_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          [NUM_LANES-1:0] demap_out_valid,
    input jh_llr_group_t [NUM_LANES-1:0] demap_out_llr,

    output logic                                    lanes_writer_valid,
    output out_beat_t                               lanes_writer_beat,
    output logic      [LLR_PER_BEAT-1:0][LLR_W-1:0] lanes_store_data,
    input  logic                                    writer_lanes_advance
);

  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int LANE_CTX_W = CTX_W - LANE_W;

  // LANE PACKERS
  logic [NUM_LANES-1:0] pack_valid;
  logic [NUM_LANES-1:0][LANE_CTX_W-1:0] pack_slot;
  logic [NUM_LANES-1:0][LLR_PER_BEAT-1:0][LLR_W-1:0] pack_data;
  logic [NUM_LANES-1:0][BEAT_COUNT_W-1:0] pack_count;
  logic [NUM_LANES-1:0] pack_last;
  logic [NUM_LANES-1:0] pack_pop;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_pack
    jh_out_pack #(
        .LANE_CTX_W(LANE_CTX_W)
    ) u_pack (
        .clk            (clk),
        .rst_n          (rst_n),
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

  // LANE ARBITRATION
  // The winner is registered as the word at the writer's first stage.
  logic w1_valid_q;
  logic [LANE_W-1:0] w1_lane_q;
  logic [LANE_CTX_W-1:0] w1_slot_q;
  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] w1_data_q;
  logic [BEAT_COUNT_W-1:0] w1_count_q;
  logic w1_last_q;
  logic w1_ready;
  logic [LANE_W-1:0] rr_q;
  logic pick_valid;
  logic [LANE_W-1:0] pick_lane;

  assign w1_ready = !w1_valid_q || writer_lanes_advance;

  always_comb begin
    pick_valid = 1'b0;
    pick_lane  = rr_q;
    for (int i = NUM_LANES - 1; i >= 0; i--) begin
      if (pack_valid[rr_q+LANE_W'(unsigned'(i))]) begin
        pick_valid = 1'b1;
        pick_lane  = rr_q + LANE_W'(unsigned'(i));
      end
    end
  end

  always_comb begin
    pack_pop = '0;
    pack_pop[pick_lane] = pick_valid && w1_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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

  // WORD TO THE WRITER
  assign lanes_writer_valid = w1_valid_q;
  assign lanes_store_data   = w1_data_q;

  always_comb begin
    lanes_writer_beat.ctx   = {w1_lane_q, w1_slot_q};
    lanes_writer_beat.count = w1_count_q;
    lanes_writer_beat.last  = w1_last_q;
  end

endmodule
