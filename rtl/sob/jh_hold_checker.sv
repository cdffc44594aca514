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
    input logic [SLOTS_PER_PIPE-1:0]                   slot_active,
    input logic [SLOTS_PER_PIPE-1:0][SAMPLE_IDX_W-1:0] slot_write_next,
    input logic [SLOTS_PER_PIPE-1:0][SAMPLE_IDX_W-1:0] slot_read_index
);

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

  for (genvar slot = 0; slot < SLOTS_PER_PIPE; slot++) begin : g_slot
    localparam bit [SLOT_W-1:0] SLOT_ID = SLOT_W'(slot);
    localparam bit [3:0] SPACING = 4'(LOOP_ISSUE_CYCLES - 1);
    localparam bit [SAMPLE_IDX_W-1:0] DEPTH = SAMPLE_IDX_W'(HOLD_DEPTH);
    logic [SAMPLE_IDX_W-1:0] level;
    logic [3:0] since_pop;
    logic pop_here;

    assign level = slot_write_next[slot] - slot_read_index[slot];
    assign pop_here = loops_hold_pop_valid && (loops_hold_pop_slot == SLOT_ID);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_pop <= 4'hf;
      end else if (pop_here) begin
        since_pop <= '0;
      end else if (since_pop != 4'hf) begin
        since_pop <= since_pop + 4'd1;
      end
    end

    // FIFO INVARIANTS
    // An unread sample must never be overwritten, and the reader never passes the writer.
    no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_active[slot] && !level[SAMPLE_IDX_W-1] |-> level <= DEPTH);

    reader_behind_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
      pop_here |-> (level != '0) && !level[SAMPLE_IDX_W-1]);

    pop_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) pop_here |-> (since_pop >= SPACING));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind jh_hold_pipe jh_hold_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .select_hold_valid   (select_hold_valid),
    .select_hold_slot    (select_hold_sample.ctx[SLOT_W-1:0]),
    .select_hold_index   (select_hold_sample.index),
    .loops_hold_pop_valid(loops_hold_pop_valid),
    .loops_hold_pop_slot (loops_hold_pop_slot),
    .hold_loops_ready    (hold_loops_ready),
    .hold_loops_valid    (hold_loops_valid),
    .slot_active         (slot_active),
    .slot_write_next     (slot_write_next),
    .slot_read_index     (slot_read_index)
);
