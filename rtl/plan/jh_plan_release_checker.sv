// Assertions on context allocation, release at the drain time and the record slot count.
module jh_plan_release_checker
  import jh_pkg::*;
#(
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int NUM_SLOTS = RECORD_SLOTS,
    localparam int SLOT_COUNT_W = $clog2(NUM_SLOTS + 1)
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,

    input logic                    arm_now,
    input logic [       CTX_W-1:0] free_ctx,
    input logic [NUM_CONTEXTS-1:0] held_q,
    input logic [NUM_CONTEXTS-1:0] drained_q,
    input logic                    release_any,
    input logic [       CTX_W-1:0] release_pick,
    input logic                    plan_all_release_valid,
    input logic [       CTX_W-1:0] plan_all_release_ctx,
    input logic [SLOT_COUNT_W-1:0] slots_used_q,
    input logic                    report_plan_slot_valid
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); p_arm_free_context :
  assert property (arm_now |-> !held_q[free_ctx])
  else $error("allocated a held context");

  // RELEASE AT THE DRAIN TIME
  // A drained context waits only for lower-numbered drained contexts, so at most one cycle
  // per context.
  logic [NUM_CONTEXTS-1:0][CTX_W:0] drained_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_wait_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (held_q[c] && drained_q[c]) begin
          drained_wait_q[c] <= drained_wait_q[c] + 1'b1;
        end else begin
          drained_wait_q[c] <= '0;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_drain_wait
    p_release_bound :
    assert property (drained_wait_q[c] <= (CTX_W + 1)'($unsigned(NUM_CONTEXTS)))
    else $error("drained context %0d not released", c);
  end

  p_release_lowest :
  assert property (release_any |-> ((held_q & drained_q) & ((NUM_CONTEXTS'(1'b1) << release_pick) -
                                                             NUM_CONTEXTS'(1'b1))) == '0)
  else $error("a lower-numbered drained context was passed over");
  p_release_next :
  assert property (release_any |=> plan_all_release_valid && plan_all_release_ctx == $past(
      release_pick
  ))
  else $error("release not broadcast in the cycle after it was chosen");
  p_release_drained :
  assert property (plan_all_release_valid |-> !held_q[plan_all_release_ctx])
  else $error("released context still held");

  // RECORD SLOTS
  p_slot_bound :
  assert property (slots_used_q <= SLOT_COUNT_W'($unsigned(NUM_SLOTS)))
  else $error("more record slots in use than the store holds");
  p_slot_return :
  assert property (report_plan_slot_valid |-> slots_used_q != '0)
  else $error("record slot returned that was never taken");

endmodule

bind jh_plan_release jh_plan_release_checker #(
    .NUM_CONTEXTS(NUM_CONTEXTS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_release_checker (.*);
