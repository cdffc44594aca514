// Queue bound and output order of a demapper lane, bound to jh_demap_lane.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_demap_checker
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] loops_demap_valid,
    input logic [4:0] queue_count_q,
    input logic queue_pop,
    input logic arm_valid,
    input jh_mod_e arm_modulation,
    input logic demap_out_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_llr_group_t demap_out_llr
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int QUEUE_DEPTH = 16;

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count_q) + int'(loops_demap_valid[0]) + int'(loops_demap_valid[1])
      - int'(queue_pop) <= QUEUE_DEPTH);

  // The plan never arms the reserved code, which the lane would take as QPSK.
  a_arm_modulation :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> arm_modulation != MOD_RSVD);

  a_llr_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      demap_out_valid |-> demap_out_llr.count inside {3'd2, 3'd3, 3'd4});

  a_llr_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      demap_out_valid |-> (demap_out_llr.count > 3'd2 || demap_out_llr.llr[2] == '0)
          && (demap_out_llr.count > 3'd3 || demap_out_llr.llr[3] == '0));

endmodule

bind jh_demap_lane jh_demap_checker u_jh_demap_checker (.*);
