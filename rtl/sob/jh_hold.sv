// Per-context hold buffers between select and the loops.
module jh_hold
  import jh_pkg::*;
#(
    parameter int PIPES = NUM_PIPES  // fewer only in a layout at reduced size
) (
    input logic clk,
    input logic rst_n,

    input logic            [PIPES-1:0] select_hold_valid,
    input jh_wide_sample_t [PIPES-1:0] select_hold_sample,

    input logic        [PIPES-1:0] sob_all_outcome_valid,
    input jh_outcome_t [PIPES-1:0] sob_all_outcome,

    input logic             plan_all_release_valid,
    input logic [CTX_W-1:0] plan_all_release_ctx,

    input logic [PIPES-1:0]             loops_hold_pop_valid,
    input logic [PIPES-1:0][SLOT_W-1:0] loops_hold_pop_slot,

    output logic            [PIPES-1:0][SLOTS_PER_PIPE-1:0] hold_loops_ready,
    output logic            [PIPES-1:0]                     hold_loops_valid,
    output jh_wide_sample_t [PIPES-1:0]                     hold_loops_sample
);

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    localparam bit [PIPE_W-1:0] PIPE_ID = PIPE_W'(pipe);
    logic release_here;
    logic outcome_here;

    assign release_here = plan_all_release_valid &&
        (plan_all_release_ctx[CTX_W-1:SLOT_W] == PIPE_ID);
    assign outcome_here = sob_all_outcome_valid[pipe] &&
        (sob_all_outcome[pipe].ctx[CTX_W-1:SLOT_W] == PIPE_ID);

    jh_hold_pipe #(
        .PIPE(pipe)
    ) u_pipe (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .select_hold_valid      (select_hold_valid[pipe]),
        .select_hold_sample     (select_hold_sample[pipe]),
        .sob_hold_outcome_valid (outcome_here),
        .sob_hold_outcome       (sob_all_outcome[pipe]),
        .plan_hold_release_valid(release_here),
        .plan_hold_release_slot (plan_all_release_ctx[SLOT_W-1:0]),
        .loops_hold_pop_valid   (loops_hold_pop_valid[pipe]),
        .loops_hold_pop_slot    (loops_hold_pop_slot[pipe]),
        .hold_loops_ready       (hold_loops_ready[pipe]),
        .hold_loops_valid       (hold_loops_valid[pipe]),
        .hold_loops_sample      (hold_loops_sample[pipe])
    );
  end

endmodule
