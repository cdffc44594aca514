// Assertions on the select output stream and the context commands.
module jh_select_checker
  import jh_pkg::*;
#(
    parameter int PIPES = NUM_PIPES
) (
    input logic clk,
    input logic rst_n,

    input logic                        plan_all_arm_valid,
    input logic            [CTX_W-1:0] plan_all_arm_ctx,
    input logic                        plan_all_release_valid,
    input logic            [CTX_W-1:0] plan_all_release_ctx,
    input logic            [PIPES-1:0] select_all_valid,
    input jh_sel_sample_t  [PIPES-1:0] select_all_sample,
    input logic            [PIPES-1:0] select_hold_valid,
    input jh_wide_sample_t [PIPES-1:0] select_hold_sample,
    input logic                        select_front_active
);

  localparam logic [SEL_EXP_W-1:0] ExpMax = SEL_EXP_W'(8);

  // REFERENCE STATE
  logic [NUM_CTX-1:0] held_q;  // armed and not yet released
  logic [NUM_CTX-1:0] feeding_q;  // armed and its last sample not yet seen
  logic [NUM_CTX-1:0][SAMPLE_IDX_W-1:0] next_index_q;
  logic [NUM_CTX-1:0] wide_feeding_q;  // armed and its last wideband sample not yet seen
  logic [NUM_CTX-1:0][SAMPLE_IDX_W-1:0] wide_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      feeding_q      <= '0;
      next_index_q   <= '0;
      wide_feeding_q <= '0;
      wide_next_q    <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (select_all_valid[p]) begin
          next_index_q[select_all_sample[p].ctx] <= select_all_sample[p].index + 1'b1;
          if (select_all_sample[p].last) begin
            feeding_q[select_all_sample[p].ctx] <= 1'b0;
          end
        end
        if (select_hold_valid[p]) begin
          wide_next_q[select_hold_sample[p].ctx] <= select_hold_sample[p].index + 1'b1;
          if (select_hold_sample[p].last) begin
            wide_feeding_q[select_hold_sample[p].ctx] <= 1'b0;
          end
        end
      end
      if (plan_all_release_valid) begin
        held_q[plan_all_release_ctx]         <= 1'b0;
        feeding_q[plan_all_release_ctx]      <= 1'b0;
        wide_feeding_q[plan_all_release_ctx] <= 1'b0;
      end
      if (plan_all_arm_valid) begin
        held_q[plan_all_arm_ctx]         <= 1'b1;
        feeding_q[plan_all_arm_ctx]      <= 1'b1;
        next_index_q[plan_all_arm_ctx]   <= '0;
        wide_feeding_q[plan_all_arm_ctx] <= 1'b1;
        wide_next_q[plan_all_arm_ctx]    <= '0;
      end
    end
  end

  // COMMANDS
  a_arm_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_all_arm_valid |-> !held_q[plan_all_arm_ctx])
  else $error("context %0d armed while held", plan_all_arm_ctx);

  // Both feeds of a context have ended by its release, so none of its samples is in flight.
  a_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_all_release_valid |->
      !feeding_q[plan_all_release_ctx] && !wide_feeding_q[plan_all_release_ctx])
  else $error("context %0d released with its feed still running", plan_all_release_ctx);

  a_arm_not_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_all_arm_valid && plan_all_release_valid |-> plan_all_arm_ctx != plan_all_release_ctx)
  else $error("context %0d armed and released together", plan_all_arm_ctx);

  // OUTPUT STREAM
  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    a_pipe_owns_context :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_all_valid[p] |-> select_all_sample[p].ctx[CTX_W-1:SLOT_W] == p[PIPE_W-1:0])
    else $error("pipe %0d carries context %0d", p, select_all_sample[p].ctx);

    a_context_feeding :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_all_valid[p] |-> feeding_q[select_all_sample[p].ctx])
    else $error("sample from context %0d outside its feed", select_all_sample[p].ctx);

    a_index_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_all_valid[p] |->
        select_all_sample[p].index == next_index_q[select_all_sample[p].ctx])
    else
      $error(
          "context %0d index %0d, expected %0d",
          select_all_sample[p].ctx,
          select_all_sample[p].index,
          next_index_q[select_all_sample[p].ctx]
      );

    a_exponent_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_all_valid[p] |-> select_all_sample[p].exponent <= ExpMax)
    else $error("exponent %0d out of range", select_all_sample[p].exponent);

    a_wide_pipe_owns_context :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_hold_valid[p] |-> select_hold_sample[p].ctx[CTX_W-1:SLOT_W] == p[PIPE_W-1:0])
    else $error("pipe %0d carries wideband context %0d", p, select_hold_sample[p].ctx);

    a_wide_feeding :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_hold_valid[p] |-> wide_feeding_q[select_hold_sample[p].ctx])
    else $error("wideband sample from context %0d outside its feed", select_hold_sample[p].ctx);

    a_wide_index_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_hold_valid[p] |->
        select_hold_sample[p].index == wide_next_q[select_hold_sample[p].ctx])
    else
      $error(
          "context %0d wideband index %0d, expected %0d",
          select_hold_sample[p].ctx,
          select_hold_sample[p].index,
          wide_next_q[select_hold_sample[p].ctx]
      );

    // The wideband feed outlasts the RRC feed, whose last window it covers.
    a_wide_after_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_hold_valid[p] && select_hold_sample[p].last |->
        !feeding_q[select_hold_sample[p].ctx])
    else $error("context %0d wideband feed ended before its RRC feed", select_hold_sample[p].ctx);

    a_wide_no_x :
    assert property (@(posedge clk) disable iff (!rst_n) select_hold_valid[p] |-> !$isunknown(
        select_hold_sample[p]
    ))
    else $error("pipe %0d wideband sample has unknown bits", p);

    a_no_data_x :
    assert property (@(posedge clk) disable iff (!rst_n) select_all_valid[p] |-> !$isunknown(
        select_all_sample[p]
    ))
    else $error("pipe %0d sample has unknown bits", p);
  end

  a_active_needs_context :
  assert property (@(posedge clk) disable iff (!rst_n) select_front_active |-> held_q != '0)
  else $error("front active with no context held");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      select_all_valid
  ) && !$isunknown(
      select_hold_valid
  ) && !$isunknown(
      select_front_active
  ))
  else $error("select control outputs unknown");

endmodule

bind jh_select jh_select_checker #(
    .PIPES(PIPES)
) u_select_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .plan_all_arm_valid    (plan_all_arm_valid),
    .plan_all_arm_ctx      (plan_all_arm.ctx),
    .plan_all_release_valid(plan_all_release_valid),
    .plan_all_release_ctx  (plan_all_release_ctx),
    .select_all_valid      (select_all_valid),
    .select_all_sample     (select_all_sample),
    .select_hold_valid     (select_hold_valid),
    .select_hold_sample    (select_hold_sample),
    .select_front_active   (select_front_active)
);
