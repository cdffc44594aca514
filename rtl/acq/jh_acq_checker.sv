// Handshake, rate and range rules of the acquisition estimators.
module jh_acq_checker
  import jh_pkg::*;
#(
    parameter int MAG_W = 27
) (
    input logic clk,
    input logic rst_n,

    input logic        [NUM_PIPES-1:0] sob_acq_valid,
    input jh_sob_acq_t [NUM_PIPES-1:0] sob_acq_sums,
    input logic        [NUM_PIPES-1:0] acq_sob_ready,
    input logic                        acq_all_valid,
    input logic        [    CTX_W-1:0] acq_all_ctx,
    input logic                        plan_all_release_valid,
    input logic        [    CTX_W-1:0] plan_all_release_ctx,

    input logic             slope_valid,
    input logic             timing_valid,
    input logic             rotated_valid,
    input logic [MAG_W-1:0] slope_magnitude,
    input logic [MAG_W-1:0] timing_magnitude,
    input logic [MAG_W-1:0] rotated_magnitude
);

  // The reset both clears the flops and disables the properties.
  // verilator lint_off SYNCASYNCNET
  localparam int LATENCY = 44;  // accept to result, cycles
  localparam int COUNT_W = 6;
  localparam logic [COUNT_W-1:0] IN_FLIGHT_MAX = COUNT_W'((LATENCY + 1) / 2);

  logic accept;
  logic [COUNT_W-1:0] in_flight_q;

  assign accept = |(sob_acq_valid & acq_sob_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight_q <= '0;
    else in_flight_q <= in_flight_q + COUNT_W'(accept) - COUNT_W'(acq_all_valid);
  end

  // HANDSHAKE
  a_ready_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acq_sob_ready))
  else $error("ready to more than one pipe");

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (acq_sob_ready & ~sob_acq_valid) == '0)
  else $error("ready to a pipe without valid sums");

  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !accept)
  else $error("sums accepted in consecutive cycles");

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    a_sums_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        sob_acq_valid[p] && !acq_sob_ready[p] |=> sob_acq_valid[p] && $stable(
        sob_acq_sums[p]
    ))
    else $error("pipe %0d dropped or changed its sums before ready", p);
  end

  // RESULTS
  a_result_pending :
  assert property (@(posedge clk) disable iff (!rst_n) acq_all_valid |-> in_flight_q != '0 || accept)
  else $error("result without accepted sums");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= IN_FLIGHT_MAX)
  else $error("%0d sets in flight", in_flight_q);

  // NOTHING OF A CONTEXT IN FLIGHT AT ITS RELEASE
  logic [PIPE_W-1:0] accept_pipe;
  logic [NUM_CTX-1:0] ctx_in_flight_q;

  always_comb begin
    accept_pipe = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (acq_sob_ready[p]) accept_pipe = PIPE_W'(unsigned'(p));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_in_flight_q <= '0;
    end else begin
      if (acq_all_valid) ctx_in_flight_q[acq_all_ctx] <= 1'b0;
      if (accept) ctx_in_flight_q[sob_acq_sums[accept_pipe].ctx] <= 1'b1;
    end
  end

  a_one_set_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> !ctx_in_flight_q[sob_acq_sums[accept_pipe].ctx])
  else $error("a second set of sums for ctx %0d", sob_acq_sums[accept_pipe].ctx);

  a_idle_at_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_all_release_valid |-> !ctx_in_flight_q[plan_all_release_ctx])
  else $error("ctx %0d released with its sums in flight", plan_all_release_ctx);

  // CORDICS IN STEP AND IN RANGE
  a_cordic_step :
  assert property (@(posedge clk) disable iff (!rst_n) slope_valid == rotated_valid && timing_valid == rotated_valid)
  else $error("CORDICs out of step");

  a_cordic_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rotated_valid |-> !slope_magnitude[MAG_W-1] && !timing_magnitude[MAG_W-1] && !rotated_magnitude[MAG_W-1])
  else $error("CORDIC magnitude overflow");

endmodule

bind jh_acq jh_acq_checker #(
    .MAG_W(MAG_W)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .sob_acq_valid    (sob_acq_valid),
    .sob_acq_sums     (sob_acq_sums),
    .acq_sob_ready    (acq_sob_ready),
    .acq_all_valid    (acq_all_valid),
    .acq_all_ctx      (acq_all_result.ctx),
    .plan_all_release_valid(plan_all_release_valid),
    .plan_all_release_ctx  (plan_all_release_ctx),
    .slope_valid      (slope_valid),
    .timing_valid     (timing_valid),
    .rotated_valid    (rotated_valid),
    .slope_magnitude  (slope_magnitude),
    .timing_magnitude (timing_magnitude),
    .rotated_magnitude(rotated_magnitude)
);
