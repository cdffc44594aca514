// Start-of-burst search, one engine per pipe.
module jh_sob
  import jh_pkg::*;
#(
    parameter int PIPES = NUM_PIPES  // fewer only in a layout at reduced size
) (
    input logic clk,
    input logic rst_n,

    input logic           [PIPES-1:0] select_all_valid,
    input jh_sel_sample_t [PIPES-1:0] select_all_sample,

    input logic                plan_all_arm_valid,
    // The search takes only the context, rate and guard of the arm command.
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_arm_t             plan_all_arm,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                plan_all_release_valid,
    input logic    [CTX_W-1:0] plan_all_release_ctx,

    input jh_cfg_sob_t host_sob_cfg,

    output logic        [PIPES-1:0] sob_acq_valid,
    output jh_sob_acq_t [PIPES-1:0] sob_acq_sums,
    input  logic        [PIPES-1:0] acq_sob_ready,
    output logic        [PIPES-1:0] sob_all_outcome_valid,
    output jh_outcome_t [PIPES-1:0] sob_all_outcome
);

  // LAST ELIGIBLE ARRIVAL
  // Arrival s lies at tick open + s x 125 D / 6, so the last one within G after T is
  // floor(12 G / (125 D)). The division by 125 is a product by ceil(2^23 / 125), exact
  // for every 14-bit guard.
  localparam int RECIP_125 = 67109;
  localparam int RECIP_SHIFT = 23;
  localparam int SCALED_W = GUARD_W + 4;
  localparam int PRODUCT_W = SCALED_W + 17;
  localparam bit [SCALED_W-1:0] TWELVE = SCALED_W'(12);
  localparam bit [PRODUCT_W-1:0] RECIP_FACTOR = PRODUCT_W'(RECIP_125);

  logic arm_valid_q1;
  logic [CTX_W-1:0] arm_ctx_q1;
  logic [RATE_W-1:0] arm_rate_q1;
  logic [PRODUCT_W-1:0] arm_product_q1;
  logic [SCALED_W-1:0] guard_scaled;

  assign guard_scaled = SCALED_W'(plan_all_arm.guard) * TWELVE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_q1 <= 1'b0;
    end else begin
      arm_valid_q1 <= plan_all_arm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_all_arm_valid) begin
      arm_ctx_q1 <= plan_all_arm.ctx;
      arm_rate_q1 <= plan_all_arm.entry.rate;
      arm_product_q1 <= PRODUCT_W'(guard_scaled) * RECIP_FACTOR;
    end
  end

  logic arm_valid_q2;
  logic [CTX_W-1:0] arm_ctx_q2;
  logic [SAMPLE_IDX_W-1:0] arm_last_step_q2;
  logic [PRODUCT_W-1:0] arm_quotient;

  assign arm_quotient = arm_product_q1 >> RECIP_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_q2 <= 1'b0;
    end else begin
      arm_valid_q2 <= arm_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (arm_valid_q1) begin
      arm_ctx_q2 <= arm_ctx_q1;
      arm_last_step_q2 <= SAMPLE_IDX_W'(arm_quotient >> (2'd3 - arm_rate_q1));
    end
  end

  // ENGINES
  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    localparam bit [PIPE_W-1:0] PIPE_ID = PIPE_W'(pipe);

    jh_sob_engine u_engine (
        .clk(clk),
        .rst_n(rst_n),
        .pipe_id(PIPE_ID),
        .select_sob_valid(select_all_valid[pipe]),
        .select_sob_sample(select_all_sample[pipe]),
        .plan_sob_arm_valid(arm_valid_q2 && (arm_ctx_q2[CTX_W-1:SLOT_W] == PIPE_ID)),
        .plan_sob_arm_slot(arm_ctx_q2[SLOT_W-1:0]),
        .plan_sob_arm_last_step(arm_last_step_q2),
        .plan_sob_release_valid(plan_all_release_valid &&
                                (plan_all_release_ctx[CTX_W-1:SLOT_W] == PIPE_ID)),
        .plan_sob_release_slot(plan_all_release_ctx[SLOT_W-1:0]),
        .host_sob_cfg(host_sob_cfg),
        .sob_acq_valid(sob_acq_valid[pipe]),
        .sob_acq_sums(sob_acq_sums[pipe]),
        .acq_sob_ready(acq_sob_ready[pipe]),
        .sob_all_outcome_valid(sob_all_outcome_valid[pipe]),
        .sob_all_outcome(sob_all_outcome[pipe])
    );
  end

endmodule
