// Assertions on the report unit: due list, record store, queues, departures and the stream.
module jh_report_checker
  import jh_pkg::*;
#(
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int NUM_SLOTS = RECORD_SLOTS,
    parameter int ORDER_DEPTH = NUM_CONTEXTS,
    localparam int STORE_SLOT_W = $clog2(NUM_SLOTS),
    localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1)
) (
    // verilator lint_off UNUSEDSIGNAL
    // A checker reads only the fields that its properties name.
    input logic clk,
    input logic rst_n,

    input logic                          sched_ctx,
    input logic                          sched_reject,
    input logic                          sched_range,
    input logic                          reject_accept,
    input logic      [              2:0] range_count_q,
    input jh_sched_t                     plan_report_sched,
    input logic      [ NUM_CONTEXTS-1:0] held_q,
    input logic                          depart,
    input logic                          armed_first,
    input logic                          reject_first,
    input logic                          range_first,
    input logic                          armed_pop,
    input logic      [ STORE_SLOT_W-1:0] armed_slot,
    input logic                          move,
    input logic                          armed_accept,
    input logic      [ORDER_COUNT_W-1:0] order_count,
    input logic                          copy_valid_q,
    input logic      [ STORE_SLOT_W-1:0] copy_slot_q,
    input logic      [ STORE_SLOT_W-1:0] slot_take,
    input logic                          slot_return,
    input logic      [ STORE_SLOT_W-1:0] slot_return_id,

    input logic                           plan_all_release_valid,
    input logic           [    CTX_W-1:0] plan_all_release_ctx,
    input logic           [NUM_PIPES-1:0] outcome_valid,
    input jh_outcome_t    [NUM_PIPES-1:0] sob_all_outcome,
    input logic                           acq_valid,
    input jh_acq_result_t                 acq_all_result,
    input logic           [NUM_PIPES-1:0] loops_valid,
    input jh_loop_end_t   [NUM_PIPES-1:0] loops_report_end,
    input logic           [NUM_LANES-1:0] demap_valid,
    input jh_demap_end_t  [NUM_LANES-1:0] demap_report_end,
    input logic                           out_report_valid,
    input jh_reserve_t                    out_report_reserve,

    input logic              m_axis_rec_tvalid,
    input logic              m_axis_rec_tready,
    input logic [AXIS_W-1:0] m_axis_rec_tdata
    // verilator lint_on UNUSEDSIGNAL
);

  // MEASUREMENTS OF CONTEXTS NOT HELD
  // A measurement must arrive while its context is held and not in the cycle of its release,
  // because the release copies the context into the record store.
  logic event_on_free;

  function automatic logic not_held(input logic [CTX_W-1:0] ctx);
    return !held_q[ctx] || (plan_all_release_valid && (plan_all_release_ctx == ctx));
  endfunction

  always_comb begin
    event_on_free = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (outcome_valid[p] && not_held(sob_all_outcome[p].ctx)) begin
        event_on_free = 1'b1;
      end
      if (loops_valid[p] && not_held(loops_report_end[p].ctx)) begin
        event_on_free = 1'b1;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (demap_valid[l] && not_held(demap_report_end[l].ctx)) begin
        event_on_free = 1'b1;
      end
    end
    if (acq_valid && not_held(acq_all_result.ctx)) begin
      event_on_free = 1'b1;
    end
    if (out_report_valid && not_held(out_report_reserve.ctx)) begin
      event_on_free = 1'b1;
    end
  end

  // RECORD SLOTS
  logic [NUM_SLOTS-1:0] slot_taken_q;
  logic [NUM_SLOTS-1:0] slot_filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_taken_q  <= '0;
      slot_filled_q <= '0;
    end else begin
      if (sched_ctx) begin
        slot_taken_q[slot_take] <= 1'b1;
      end
      if (copy_valid_q) begin
        slot_filled_q[copy_slot_q] <= 1'b1;
      end
      if (slot_return) begin
        slot_taken_q[slot_return_id]  <= 1'b0;
        slot_filled_q[slot_return_id] <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INTAKE
  p_context_free_at_insert :
  assert property (sched_ctx |-> !held_q[plan_report_sched.ctx])
  else $error("context scheduled while still held");
  p_slot_free_at_insert :
  assert property (sched_ctx |-> !slot_taken_q[slot_take])
  else $error("record slot taken twice");
  p_order_room :
  assert property (sched_ctx |-> order_count < ORDER_COUNT_W'($unsigned(ORDER_DEPTH)))
  else $error("due list full");
  p_reject_room :
  assert property (sched_reject |-> reject_accept)
  else $error("reject queue full");
  p_range_room :
  assert property (sched_range |-> range_count_q < 3'd4)
  else $error("frame-ended range queue full");
  p_range_bounds :
  assert property (sched_range |-> plan_report_sched.index <= plan_report_sched.last_index)
  else $error("empty frame-ended range");
  p_armed_room :
  assert property (move |-> armed_accept)
  else $error("armed record queue full");

  // RELEASE
  p_release_held :
  assert property (plan_all_release_valid |-> held_q[plan_all_release_ctx])
  else $error("release of a context the report does not hold");
  p_event_held :
  assert property (!event_on_free)
  else $error("measurement for a context not held, or in the cycle of its release");
  p_copy_taken :
  assert property (copy_valid_q |-> slot_taken_q[copy_slot_q] && !slot_filled_q[copy_slot_q])
  else $error("release copied into a slot not taken or already filled");

  // DEPARTURE
  p_one_source :
  assert property ($onehot0({armed_first, reject_first, range_first}))
  else $error("two sources chosen for one departure");
  p_depart_source :
  assert property (depart |-> armed_first || reject_first || range_first)
  else $error("departure without a record");
  p_depart_released :
  assert property (armed_pop |-> slot_filled_q[armed_slot])
  else $error("record departs before its context was released");

  // RECORD STREAM
  p_record_stable :
  assert property (m_axis_rec_tvalid && !m_axis_rec_tready |=> m_axis_rec_tvalid && $stable(
      m_axis_rec_tdata
  ))
  else $error("record beat changed before it was taken");

endmodule

bind jh_report jh_report_checker #(
    .NUM_CONTEXTS(NUM_CONTEXTS),
    .NUM_SLOTS   (NUM_SLOTS),
    .ORDER_DEPTH (ORDER_DEPTH)
) u_report_checker (
    .armed_slot (armed_head.armed.slot),
    .order_count(u_order.count_q),
    .*
);
