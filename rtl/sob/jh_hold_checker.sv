// Assertions on the hold buffer of one pipe.
// The assertions disable on the asynchronous reset, which the linter reports as a synchronous use.
/* verilator lint_off SYNCASYNCNET */
module jh_hold_checker
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                        select_hold_valid,
    input logic [        SLOT_W-1:0]                   select_hold_slot,
    input logic [  SAMPLE_IDX_W-1:0]                   select_hold_index,
    input logic                                        loops_hold_pop_valid,
    input logic [        SLOT_W-1:0]                   loops_hold_pop_slot,
    input logic [SLOTS_PER_PIPE-1:0]                   hold_loops_ready,
    input logic                                        hold_loops_valid,
    input logic                                        plan_hold_release_valid,
    input logic [        SLOT_W-1:0]                   plan_hold_release_slot,
    input logic                                        detect_valid_d1,
    input logic [        SLOT_W-1:0]                   detect_slot_d1,
    input logic                                        detect_valid_d2,
    input logic [        SLOT_W-1:0]                   detect_slot_d2,
    input logic [  SAMPLE_IDX_W-1:0]                   detect_first_d2,
    input logic [SLOTS_PER_PIPE-1:0][SAMPLE_IDX_W-1:0] slot_write_next,
    input logic [SLOTS_PER_PIPE-1:0][SAMPLE_IDX_W-1:0] slot_read_index
);

  localparam logic [SAMPLE_IDX_W-1:0] Depth = SAMPLE_IDX_W'(HOLD_DEPTH);
  localparam int SINCE_W = 4;
  localparam logic [SINCE_W-1:0] SinceMax = '1;
  localparam logic [SINCE_W-1:0] PopSpacing = SINCE_W'(SLOTS_PER_PIPE - 1);
  localparam logic [SINCE_W-1:0] ReadLatency = SINCE_W'(HOLD_READ_LATENCY);
  localparam logic [SAMPLE_IDX_W-1:0] IndexOne = SAMPLE_IDX_W'(1);

  // HANDSHAKE
  pop_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    loops_hold_pop_valid |-> hold_loops_ready[loops_hold_pop_slot]);

  data_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    loops_hold_pop_valid |-> ##HOLD_READ_LATENCY hold_loops_valid);

  no_data_without_pop :
  assert property (@(posedge clk) disable iff (!rst_n) hold_loops_valid |-> $past(
      loops_hold_pop_valid, HOLD_READ_LATENCY
  ));

  // WRITE ORDER
  samples_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    select_hold_valid && (select_hold_index != '0) |->
      select_hold_index == slot_write_next[select_hold_slot]);

  // FIRST SAMPLE OF A DETECTION
  // Sample m0 must still be in the buffer when the slot starts to present it.
  logic [SAMPLE_IDX_W-1:0] first_level;

  assign first_level = slot_write_next[detect_slot_d2] - detect_first_d2;

  first_sample_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    detect_valid_d2 && !first_level[SAMPLE_IDX_W-1] |-> first_level <= Depth)
  else
    $error(
        "slot %0d detected after its sample %0d was overwritten", detect_slot_d2, detect_first_d2
    );

  for (genvar slot = 0; slot < SLOTS_PER_PIPE; slot++) begin : g_slot
    localparam logic [SLOT_W-1:0] SlotId = SLOT_W'(slot);
    logic [SAMPLE_IDX_W-1:0] level;
    logic [SAMPLE_IDX_W-1:0] newest_next;  // index after the newest write
    logic [SAMPLE_IDX_W-1:0] pop_ahead;
    logic [SINCE_W-1:0] since_pop;
    logic pop_here;
    logic write_here;
    logic release_here;

    assign level = slot_write_next[slot] - slot_read_index[slot];
    assign pop_here = loops_hold_pop_valid && (loops_hold_pop_slot == SlotId);
    assign write_here = select_hold_valid && (select_hold_slot == SlotId);
    assign release_here = plan_hold_release_valid && (plan_hold_release_slot == SlotId);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_pop <= SinceMax;
      end else if (pop_here) begin
        since_pop <= '0;
      end else if (since_pop != SinceMax) begin
        since_pop <= since_pop + 1'b1;
      end
    end

    // FIFO INVARIANTS
    // A pop must find its sample not yet overwritten, a write of this cycle included. The
    // check is made at the pop, because the loops stop popping after their last window while
    // select writes the slot until its wideband feed ends, and that writer may lap the reader.
    assign newest_next = write_here ? select_hold_index + IndexOne : slot_write_next[slot];
    assign pop_ahead   = newest_next - slot_read_index[slot];

    pop_not_overwritten :
    assert property (@(posedge clk) disable iff (!rst_n) pop_here |-> pop_ahead <= Depth)
    else
      $error(
          "slot %0d pops sample %0d after sample %0d overwrote it",
          slot,
          slot_read_index[slot],
          slot_read_index[slot] + Depth
      );

    reader_behind_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
      pop_here |-> (level != '0) && !level[SAMPLE_IDX_W-1]);

    // The matched filter visits a slot once per 8-cycle schedule.
    pop_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) pop_here |-> (since_pop >= PopSpacing));

    // RELEASE
    release_nothing_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_here |-> !pop_here && (since_pop >= ReadLatency) && !write_here &&
        !(detect_valid_d1 && (detect_slot_d1 == SlotId)) &&
        !(detect_valid_d2 && (detect_slot_d2 == SlotId)))
    else $error("slot %0d released with a pop, write or detection in flight", slot);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind jh_hold_pipe jh_hold_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .select_hold_valid      (select_hold_valid),
    .select_hold_slot       (select_hold_sample.ctx[SLOT_W-1:0]),
    .select_hold_index      (select_hold_sample.index),
    .loops_hold_pop_valid   (loops_hold_pop_valid),
    .loops_hold_pop_slot    (loops_hold_pop_slot),
    .hold_loops_ready       (hold_loops_ready),
    .hold_loops_valid       (hold_loops_valid),
    .plan_hold_release_valid(plan_hold_release_valid),
    .plan_hold_release_slot (plan_hold_release_slot),
    .detect_valid_d1        (detect_valid_d1),
    .detect_slot_d1         (detect_slot_d1),
    .detect_valid_d2        (detect_valid_d2),
    .detect_slot_d2         (detect_slot_d2),
    .detect_first_d2        (detect_first_d2),
    .slot_write_next        (slot_write_next),
    .slot_read_index        (slot_read_index)
);
