// Assertions on the start-of-burst search engine of one pipe.
// The assertions disable on the asynchronous reset, which the linter reports as a synchronous use.
/* verilator lint_off SYNCASYNCNET */
module jh_sob_checker
  import jh_pkg::*;
#(
    parameter int MIN_SPACING = 7,  // cycles between two samples of one context
    parameter int STEP_LATENCY = 29  // sample to the last state its step writes
) (
    input logic clk,
    input logic rst_n,

    input logic              select_sob_valid,
    input logic [SLOT_W-1:0] select_sob_slot,

    input logic              plan_sob_arm_valid,
    input logic [SLOT_W-1:0] plan_sob_arm_slot,
    input logic              plan_sob_release_valid,
    input logic [SLOT_W-1:0] plan_sob_release_slot,

    input logic              sob_all_outcome_valid,
    input logic [SLOT_W-1:0] sob_all_outcome_slot,
    input logic              sob_all_outcome_detected,

    input logic                     sob_acq_valid,
    input logic        [SLOT_W-1:0] sob_acq_slot,
    input jh_sob_acq_t              sob_acq_sums,
    input logic                     acq_sob_ready
);

  // HANDSHAKE
  sums_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    sob_acq_valid && !acq_sob_ready |=> sob_acq_valid && $stable(
      sob_acq_sums
  ));

  // PER-CONTEXT BOOKKEEPING
  logic [SLOTS_PER_PIPE-1:0] armed;
  logic [SLOTS_PER_PIPE-1:0] decided;
  logic [SLOTS_PER_PIPE-1:0] detected;
  logic [SLOTS_PER_PIPE-1:0] delivered;

  for (genvar slot = 0; slot < SLOTS_PER_PIPE; slot++) begin : g_slot
    localparam bit [SLOT_W-1:0] SLOT_ID = SLOT_W'(slot);
    localparam bit [3:0] SPACING = 4'(MIN_SPACING - 1);
    logic arm_here;
    logic release_here;
    logic outcome_here;
    logic transfer_here;
    logic sample_here;
    logic [3:0] since_sample;
    logic [7:0] step_in_flight;  // cycles until the slot's newest step is finished

    assign arm_here = plan_sob_arm_valid && (plan_sob_arm_slot == SLOT_ID);
    assign release_here = plan_sob_release_valid && (plan_sob_release_slot == SLOT_ID);
    assign outcome_here = sob_all_outcome_valid && (sob_all_outcome_slot == SLOT_ID);
    assign transfer_here = sob_acq_valid && acq_sob_ready && (sob_acq_slot == SLOT_ID);
    assign sample_here = select_sob_valid && (select_sob_slot == SLOT_ID);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed[slot] <= 1'b0;
        decided[slot] <= 1'b0;
        detected[slot] <= 1'b0;
        delivered[slot] <= 1'b0;
      end else if (arm_here || release_here) begin
        armed[slot] <= arm_here;
        decided[slot] <= 1'b0;
        detected[slot] <= 1'b0;
        delivered[slot] <= 1'b0;
      end else begin
        if (outcome_here) begin
          decided[slot]  <= 1'b1;
          detected[slot] <= sob_all_outcome_detected;
        end
        if (transfer_here) begin
          delivered[slot] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_sample <= 4'hf;
      end else if (sample_here) begin
        since_sample <= '0;
      end else if (since_sample != 4'hf) begin
        since_sample <= since_sample + 4'd1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_in_flight <= '0;
      end else if (sample_here) begin
        step_in_flight <= 8'(STEP_LATENCY);
      end else if (step_in_flight != '0) begin
        step_in_flight <= step_in_flight - 8'd1;
      end
    end

    // NOTHING OF A CONTEXT IN FLIGHT AT ITS RELEASE
    nothing_in_flight_at_release :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_here |-> step_in_flight == '0 && !(sob_acq_valid && sob_acq_slot == SLOT_ID));

    // ONE OUTCOME PER ARMED CONTEXT
    outcome_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      outcome_here |-> armed[slot] && !decided[slot]);

    outcome_before_release :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_here && armed[slot] |-> decided[slot]);

    // SUMS ONCE PER DETECTION
    sums_only_when_detected :
    assert property (@(posedge clk) disable iff (!rst_n)
      transfer_here |-> detected[slot] && !delivered[slot]);

    sums_before_release :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_here && detected[slot] |-> delivered[slot]);

    // The decision reads and writes a context's best within this many cycles.
    sample_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) sample_here |-> since_sample >= SPACING);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind jh_sob_engine jh_sob_checker #(
    .STEP_LATENCY(STEP_LATENCY)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .select_sob_valid        (select_sob_valid),
    .select_sob_slot         (select_sob_sample.ctx[SLOT_W-1:0]),
    .plan_sob_arm_valid      (plan_sob_arm_valid),
    .plan_sob_arm_slot       (plan_sob_arm_slot),
    .plan_sob_release_valid  (plan_sob_release_valid),
    .plan_sob_release_slot   (plan_sob_release_slot),
    .sob_all_outcome_valid   (sob_all_outcome_valid),
    .sob_all_outcome_slot    (sob_all_outcome.ctx[SLOT_W-1:0]),
    .sob_all_outcome_detected(sob_all_outcome.detected),
    .sob_acq_valid           (sob_acq_valid),
    .sob_acq_slot            (sob_acq_sums.ctx[SLOT_W-1:0]),
    .sob_acq_sums            (sob_acq_sums),
    .acq_sob_ready           (acq_sob_ready)
);
