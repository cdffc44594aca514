// Room in the done queue of the soft-bit buffer, bound to jh_out_done.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_out_done_checker (
    input logic clk,
    input logic rst_n,
    input logic writer_done_push,
    input logic done_full
);

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) writer_done_push |-> !done_full);

endmodule

bind jh_out_done jh_out_done_checker u_jh_out_done_checker (.*);
