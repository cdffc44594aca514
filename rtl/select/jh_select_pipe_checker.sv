// Assertions on the context schedule inside one select pipe.
module jh_select_pipe_checker
  import jh_pkg::*;
  import jh_select_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   buffer_pipe_read_valid,
    input logic                   start_c0,
    input logic [FRAME_NUM_W-1:0] frame_lag,
    input logic                   process_c1,
    input logic [     WAIT_W-1:0] wait_count,
    input logic [     FRAC_W-1:0] frac,
    input logic                   emit,
    input logic                   last,
    input logic                   rrc_valid,
    input logic [     SLOT_W-1:0] rrc_slot
);

  localparam logic [FRAC_W-1:0] FracLimit = FRAC_W'(POS_SAMPLE);

  // A context starts on its own first frame, never late.
  a_start_on_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_pipe_read_valid && start_c0 |-> frame_lag == '0)
  else $error("context started %0d frames late", frame_lag);

  a_wait_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) process_c1 |-> wait_count != '0)
  else $error("output wait count ran out");

  a_frac_range :
  assert property (@(posedge clk) disable iff (!rst_n) process_c1 |-> frac < FracLimit)
  else $error("output position %0d outside its sample", frac);

  a_last_needs_emit :
  assert property (@(posedge clk) disable iff (!rst_n) last |-> emit)
  else $error("last flag without a sample");

  // The power tracker reads a slot's entry a cycle before it writes the update.
  logic rrc_valid_prev;
  logic [SLOT_W-1:0] rrc_slot_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrc_valid_prev <= 1'b0;
      rrc_slot_prev  <= '0;
    end else begin
      rrc_valid_prev <= rrc_valid;
      rrc_slot_prev  <= rrc_slot;
    end
  end

  a_tracker_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrc_valid && rrc_valid_prev |-> rrc_slot != rrc_slot_prev)
  else $error("slot %0d has outputs in consecutive cycles", rrc_slot);

endmodule

bind jh_select_pipe jh_select_pipe_checker u_pipe_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .buffer_pipe_read_valid(buffer_pipe_read_valid),
    .start_c0              (start_c0),
    .frame_lag             (frame_lag),
    .process_c1            (process_c1),
    .wait_count            (ctx_c1.wait_count),
    .frac                  (ctx_c1.frac),
    .emit                  (emit),
    .last                  (last),
    .rrc_valid             (rrc_valid),
    .rrc_slot              (rrc_tag.slot)
);
