// Word queue bound of a lane packer, bound to jh_out_pack.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_out_pack_checker (
    input logic clk,
    input logic rst_n,
    input logic [5:0] queue_count_q,
    input logic [1:0] push_count,
    input logic queue_pop
);

  localparam int QUEUE_DEPTH = 32;

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count_q) + int'(push_count) - int'(queue_pop) <= QUEUE_DEPTH);

endmodule

bind jh_out_pack jh_out_pack_checker u_jh_out_pack_checker (.*);
