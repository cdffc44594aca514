// Assertions on the report unit: due list, queues, departures and the record stream.
module jh_report_checker
  import jh_pkg::*;
#(
    parameter int NUM_CONTEXTS = NUM_CTX
) (
    // verilator lint_off UNUSEDSIGNAL
    // A checker reads only the fields that its properties name.
    input logic clk,
    input logic rst_n,

    input logic                         sched_ctx,
    input logic                         sched_reject,
    input logic                         sched_range,
    input logic                         reject_accept,
    input logic      [             2:0] range_count_q,
    input jh_sched_t                    plan_report_sched,
    input logic      [NUM_CONTEXTS-1:0] held_q,
    input logic                         dep_valid_q,
    input logic                         dep_has_ctx_q,
    input logic      [       CTX_W-1:0] dep_ctx_q,
    input logic                         depart,
    input logic                         order_first,
    input logic                         reject_first,
    input logic                         range_first,

    input logic              report_plan_release_valid,
    input logic              m_axis_rec_tvalid,
    input logic              m_axis_rec_tready,
    input logic [AXIS_W-1:0] m_axis_rec_tdata
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INTAKE
  p_context_free_at_insert :
  assert property (sched_ctx |-> !held_q[plan_report_sched.ctx])
  else $error("context scheduled while its record is pending");
  p_reject_room :
  assert property (sched_reject |-> reject_accept)
  else $error("reject queue full");
  p_range_room :
  assert property (sched_range |-> range_count_q < 3'd4)
  else $error("frame-ended range queue full");
  p_range_bounds :
  assert property (sched_range |-> plan_report_sched.index <= plan_report_sched.last_index)
  else $error("empty frame-ended range");

  // DEPARTURE
  p_one_source :
  assert property ($onehot0({order_first, reject_first, range_first}))
  else $error("two sources chosen for one departure");
  p_depart_held :
  assert property (dep_valid_q && dep_has_ctx_q |-> held_q[dep_ctx_q])
  else $error("record departs for a context not held");
  p_release_follows :
  assert property (dep_valid_q && dep_has_ctx_q |=> report_plan_release_valid)
  else $error("context not released with its record");
  p_depart_source :
  assert property (depart |-> order_first || reject_first || range_first)
  else $error("departure without a record");

  // RECORD STREAM
  p_record_stable :
  assert property (m_axis_rec_tvalid && !m_axis_rec_tready |=> m_axis_rec_tvalid && $stable(
      m_axis_rec_tdata
  ))
  else $error("record beat changed before it was taken");

endmodule

bind jh_report jh_report_checker #(.NUM_CONTEXTS(NUM_CONTEXTS)) u_report_checker (.*);
