// Writer rules of the soft-bit buffer, bound to jh_out_writer.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_out_writer_checker
  import jh_pkg::*;
  import jh_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lanes_writer_valid,
    input logic w1_active,
    input logic [CTX_W-1:0] w1_ctx,
    input logic pool_pop,
    input logic store_writer_pool_valid,
    input logic [NUM_CTX-1:0][USED_W-1:0] ctx_used_q,
    input logic [NUM_CTX-1:0][USED_W-1:0] ctx_reserved_q,
    input logic w2_valid_q,
    input logic sweep_push_q
);

  a_writer_context :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_writer_valid |-> w1_active);
  a_pool_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pool_pop |-> store_writer_pool_valid);
  a_within_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_pop |-> ctx_used_q[w1_ctx] < ctx_reserved_q[w1_ctx]);
  a_done_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(w2_valid_q && sweep_push_q));

endmodule

bind jh_out_writer jh_out_writer_checker u_jh_out_writer_checker (.*);
