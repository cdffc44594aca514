// Rules of the test burst adder, bound to jh_tbg.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_tbg_checker
  import jh_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               dp_hold,
    input logic          [BINS_PER_CYCLE-1:0] hit,
    input logic                               late_q,
    input logic                               running_q,
    input logic                               added_q,
    // only the modulation is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_tbg_burst_t                      host_tbg_burst
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ONE SAMPLE PER FRAME
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit));

  // NOTHING ADDED UNDER THE DATAPATH RESET
  a_quiet_in_dp_reset :
  assert property (@(posedge clk) disable iff (!rst_n) dp_hold |-> hit == '0);

  // The shaper runs ahead of the channelizer, so once a burst is being added its next sample
  // is ready before its bin comes round again.
  a_never_behind :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && added_q && !dp_hold |-> !late_q);

  // The host refuses modulation code 3, so no burst runs with it.
  a_known_modulation :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q |-> host_tbg_burst.modulation != MOD_RSVD);

endmodule

bind jh_tbg jh_tbg_checker u_jh_tbg_checker (.*);
