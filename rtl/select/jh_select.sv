// Burst selector: bin frame buffer and eight pipes of eight contexts.
module jh_select
  import jh_pkg::*;
#(
    parameter int PIPES = NUM_PIPES  // fewer only in a layout at reduced size
) (
    input logic clk,
    // The bound checker samples rst_n for disable iff, which is not a second reset path.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                                chan_select_valid,
    input jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_select_bins,

    input logic    [TICK_W-1:0] plan_all_tick,
    input logic                 plan_all_arm_valid,
    input jh_arm_t              plan_all_arm,
    input logic                 plan_all_release_valid,
    input logic    [ CTX_W-1:0] plan_all_release_ctx,

    output logic           [PIPES-1:0] select_all_valid,
    output jh_sel_sample_t [PIPES-1:0] select_all_sample,

    output logic            [PIPES-1:0] select_hold_valid,
    output jh_wide_sample_t [PIPES-1:0] select_hold_sample,

    output logic select_front_active
);

  if (!jh_select_pkg::LEADS_MATCH) begin : g_lead_check
    $error("the plan's lookahead A(r) is not the start history 16 H(r) plus 2 ARM_MARGIN");
  end

  logic buffer_pipe_read_valid;
  logic [SLOT_W-1:0] buffer_pipe_read_slot;
  logic [FRAME_NUM_W-1:0] buffer_pipe_read_frame;
  logic [PIPES-1:0][BIN_IDX_W-1:0] pipe_buffer_bin;
  jh_bin_cplx_t [PIPES-1:0] buffer_pipe_sample;
  logic [PIPES-1:0] pipe_front_active;

  jh_select_frame_buffer #(
      .PIPES(PIPES)
  ) u_buffer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .chan_select_valid     (chan_select_valid),
      .chan_select_bins      (chan_select_bins),
      .buffer_pipe_read_valid(buffer_pipe_read_valid),
      .buffer_pipe_read_slot (buffer_pipe_read_slot),
      .buffer_pipe_read_frame(buffer_pipe_read_frame),
      .pipe_buffer_bin       (pipe_buffer_bin),
      .buffer_pipe_sample    (buffer_pipe_sample)
  );

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    jh_select_pipe #(
        .PIPE(p)
    ) u_pipe (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .buffer_pipe_read_valid(buffer_pipe_read_valid),
        .buffer_pipe_read_slot (buffer_pipe_read_slot),
        .buffer_pipe_read_frame(buffer_pipe_read_frame),
        .pipe_buffer_bin       (pipe_buffer_bin[p]),
        .buffer_pipe_sample    (buffer_pipe_sample[p]),
        .plan_all_tick         (plan_all_tick),
        .plan_all_arm_valid    (plan_all_arm_valid),
        .plan_all_arm          (plan_all_arm),
        .plan_all_release_valid(plan_all_release_valid),
        .plan_all_release_ctx  (plan_all_release_ctx),
        .pipe_all_valid        (select_all_valid[p]),
        .pipe_all_sample       (select_all_sample[p]),
        .pipe_hold_valid       (select_hold_valid[p]),
        .pipe_hold_sample      (select_hold_sample[p]),
        .pipe_front_active     (pipe_front_active[p])
    );
  end

  // The flags are registered per context, so the OR adds no cycle.
  assign select_front_active = |pipe_front_active;

endmodule
