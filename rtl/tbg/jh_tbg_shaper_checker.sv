// Occupancy of the shaper's output FIFO, bound to jh_tbg_shaper.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_tbg_shaper_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       fifo_push,
    input logic       fifo_pop,
    input logic [1:0] fifo_count_q,
    input logic [1:0] occupancy_q
);

  localparam int FIFO_DEPTH = 2;

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && !fifo_pop |-> fifo_count_q < 2'(unsigned'(FIFO_DEPTH)));
  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count_q != '0);
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_q <= 2'(unsigned'(FIFO_DEPTH)));

endmodule

bind jh_tbg_shaper jh_tbg_shaper_checker u_jh_tbg_shaper_checker (.*);
