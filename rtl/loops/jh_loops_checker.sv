// Issue spacing, end-of-burst and release rules of one loop engine.
module jh_loops_checker
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the checker reads context numbers only
    // verilator lint_off UNUSEDSIGNAL
    input logic           acq_loops_valid,
    input jh_acq_result_t acq_loops_result,

    input logic           [SLOTS_PER_PIPE-1:0] mf_engine_ready,
    input logic                                mf_engine_valid,
    input jh_loops_pkg::mf_sample_t            mf_engine_sample,
    input logic                                engine_mf_pop_valid,
    input logic           [        SLOT_W-1:0] engine_mf_pop_slot,
    input logic                                issue_valid,           // pop or padding

    input logic              plan_loops_release_valid,
    input logic [SLOT_W-1:0] plan_loops_release_slot,

    input logic         loops_demap_valid,
    input jh_symbol_t   loops_demap_symbol,
    input logic         loops_report_valid,
    input jh_loop_end_t loops_report_end
    // verilator lint_on UNUSEDSIGNAL
);

  // The reset both clears the flops and disables the properties.
  // verilator lint_off SYNCASYNCNET
  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int SINCE_W = $clog2(LOOP_ISSUE_CYCLES) + 1;
  localparam logic [SINCE_W-1:0] SPACING = SINCE_W'(LOOP_ISSUE_CYCLES);
  localparam logic [SINCE_W-1:0] ONE = SINCE_W'(1);

  // CYCLES SINCE EACH SLOT'S LAST ISSUE
  logic [SLOTS_PER_PIPE-1:0][SINCE_W-1:0] since_q;
  logic [SLOTS_PER_PIPE-1:0] ended_q;  // last symbol of the burst has left
  logic [SLOTS_PER_PIPE-1:0] feed_over_q;  // sample flagged last has arrived
  logic [SLOTS_PER_PIPE-1:0] ready_q;
  logic [SLOTS_PER_PIPE-1:0] loaded_q;  // acquisition result taken since the release
  logic [SLOTS_PER_PIPE-1:0] reported_q;  // frequency report has left

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '1;
      ended_q <= '0;
      feed_over_q <= '0;
      ready_q <= '0;
      loaded_q <= '0;
      reported_q <= '0;
    end else begin
      ready_q <= mf_engine_ready;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (issue_valid && engine_mf_pop_slot == SLOT_W'(s)) since_q[s] <= ONE;
        else if (since_q[s] != '1) since_q[s] <= since_q[s] + 1'b1;
        if (acq_loops_valid && acq_loops_result.ctx[SLOT_W-1:0] == SLOT_W'(s)) begin
          feed_over_q[s] <= 1'b0;
        end else if (mf_engine_valid && mf_engine_sample.last &&
                     mf_engine_sample.ctx[SLOT_W-1:0] == SLOT_W'(s)) begin
          feed_over_q[s] <= 1'b1;
        end
        if (plan_loops_release_valid && plan_loops_release_slot == SLOT_W'(s)) begin
          loaded_q[s] <= 1'b0;
          reported_q[s] <= 1'b0;
        end else if (acq_loops_valid && acq_loops_result.ctx[SLOT_W-1:0] == SLOT_W'(s)) begin
          loaded_q[s] <= 1'b1;
          reported_q[s] <= 1'b0;
        end else if (loops_report_valid && loops_report_end.ctx[SLOT_W-1:0] == SLOT_W'(s)) begin
          reported_q[s] <= 1'b1;
        end
        if (acq_loops_valid && acq_loops_result.ctx[SLOT_W-1:0] == SLOT_W'(s)) begin
          ended_q[s] <= 1'b0;
        end else if (loops_demap_valid && loops_demap_symbol.last &&
                     loops_demap_symbol.ctx[SLOT_W-1:0] == SLOT_W'(s)) begin
          ended_q[s] <= 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    localparam logic [SLOT_W-1:0] SLOT_ID = s;
    logic pop_here;
    logic issue_here;
    assign pop_here   = engine_mf_pop_valid && engine_mf_pop_slot == SLOT_ID;
    assign issue_here = issue_valid && engine_mf_pop_slot == SLOT_ID;

    a_issue_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) issue_here |-> since_q[s] >= SPACING)
    else $error("slot %0d issued twice within %0d cycles", s, LOOP_ISSUE_CYCLES);

    a_pop_issue :
    assert property (@(posedge clk) disable iff (!rst_n) pop_here |-> issue_valid)
    else $error("slot %0d popped outside an issue", s);

    a_no_pop_after_feed :
    assert property (@(posedge clk) disable iff (!rst_n) pop_here |-> !feed_over_q[s])
    else $error("slot %0d popped after its sample flagged last", s);

    a_issue_ready :
    assert property (@(posedge clk) disable iff (!rst_n) pop_here |-> ready_q[s])
    else $error("slot %0d issued without a ready sample", s);
  end

  logic [HOLD_READ_LATENCY-1:0] pop_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pop_delay_q <= '0;
    else pop_delay_q <= {pop_delay_q[HOLD_READ_LATENCY-2:0], engine_mf_pop_valid};
  end

  a_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n) mf_engine_valid == pop_delay_q[HOLD_READ_LATENCY-1])
  else $error("hold data without a pop %0d cycles before", HOLD_READ_LATENCY);

  a_nothing_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      loops_demap_valid |-> !ended_q[loops_demap_symbol.ctx[SLOT_W-1:0]])
  else $error("symbol of ctx %0d after its last symbol", loops_demap_symbol.ctx);

  // A released context has either never started or sent its report, which follows its last issue.
  a_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_loops_release_valid |-> !loaded_q[plan_loops_release_slot] ||
      reported_q[plan_loops_release_slot])
  else $error("slot %0d released while the engine still works on it", plan_loops_release_slot);

  a_report_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      loops_report_valid |-> ended_q[loops_report_end.ctx[SLOT_W-1:0]])
  else $error("frequency report of ctx %0d before its last symbol", loops_report_end.ctx);

endmodule

bind jh_loops_engine jh_loops_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .acq_loops_valid     (acq_loops_valid),
    .acq_loops_result    (acq_loops_result),
    .mf_engine_ready    (mf_engine_ready),
    .mf_engine_valid    (mf_engine_valid),
    .mf_engine_sample   (mf_engine_sample),
    .engine_mf_pop_valid(engine_mf_pop_valid),
    .engine_mf_pop_slot (engine_mf_pop_slot),
    .issue_valid         (issue_valid),
    .plan_loops_release_valid(plan_loops_release_valid),
    .plan_loops_release_slot(plan_loops_release_slot),
    .loops_demap_valid   (loops_demap_valid),
    .loops_demap_symbol  (loops_demap_symbol),
    .loops_report_valid  (loops_report_valid),
    .loops_report_end    (loops_report_end)
);
