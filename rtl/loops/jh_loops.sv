// Tracking loops of all pipes, a matched filter and a loop engine of eight contexts per pipe.
module jh_loops
  import jh_pkg::*;
  import jh_loops_pkg::*;
#(
    parameter int PIPES = NUM_PIPES  // fewer only in a layout at reduced size
) (
    input logic clk,
    input logic rst_n,

    input logic           acq_all_valid,
    input jh_acq_result_t acq_all_result,

    input  logic            [PIPES-1:0][SLOTS_PER_PIPE-1:0] hold_loops_ready,
    input  logic            [PIPES-1:0]                     hold_loops_valid,
    input  jh_wide_sample_t [PIPES-1:0]                     hold_loops_sample,
    output logic            [PIPES-1:0]                     loops_hold_pop_valid,
    output logic            [PIPES-1:0][        SLOT_W-1:0] loops_hold_pop_slot,

    input logic                plan_all_arm_valid,
    // only the context, open tick, length, rate and modulation of an arm command are kept
    // verilator lint_off UNUSEDSIGNAL
    input jh_arm_t             plan_all_arm,
    // verilator lint_on UNUSEDSIGNAL
    input logic                plan_all_release_valid,
    input logic    [CTX_W-1:0] plan_all_release_ctx,

    input jh_cfg_loops_t host_loops_cfg,

    output logic         [PIPES-1:0] loops_demap_valid,
    output jh_symbol_t   [PIPES-1:0] loops_demap_symbol,
    output logic         [PIPES-1:0] loops_report_valid,
    output jh_loop_end_t [PIPES-1:0] loops_report_end
);

  // MATCHED FILTER START STATE
  logic load_mf_valid;
  logic [CTX_W-1:0] load_mf_ctx;
  logic [31:0] load_mf_theta;
  logic [31:0] load_mf_step;
  logic [SAMPLE_IDX_W-1:0] load_mf_first;
  logic [SAMPLE_IDX_W-1:0] load_mf_target;
  logic [MF_FRAC_W-1:0] load_mf_frac;

  jh_loops_mf_load u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .plan_all_arm_valid(plan_all_arm_valid),
      .plan_all_arm_ctx(plan_all_arm.ctx),
      .plan_all_arm_open_low(plan_all_arm.open_tick[3:0]),
      .plan_all_arm_rate(plan_all_arm.entry.rate),
      .acq_all_valid (acq_all_valid),
      .acq_all_result(acq_all_result),
      .load_mf_valid (load_mf_valid),
      .load_mf_ctx   (load_mf_ctx),
      .load_mf_theta (load_mf_theta),
      .load_mf_step  (load_mf_step),
      .load_mf_first (load_mf_first),
      .load_mf_target(load_mf_target),
      .load_mf_frac  (load_mf_frac)
  );

  // ENGINE ARMING
  // The engines take a burst's modulation, stage switch points and stage 0 shifts one cycle
  // after its arm command. The gains row is read from the configuration in the arm cycle, so a
  // later write to the table leaves the burst's loops as they were armed.
  if (LOOP_STAGE1_SIXTEENTHS != 3 || LOOP_STAGE2_SIXTEENTHS != 12) begin : g_sixteenths
    $error("the switch points are built as 3 Nd >> 4 and 3 Nd >> 2");
  end

  localparam logic [LEN_W-1:0] PREAMBLE_SYMBOLS = LEN_W'(PREAMBLE_LEN);

  logic arm_engine_valid_q;
  logic [CTX_W-1:0] arm_engine_ctx_q;
  logic [LEN_W-1:0] arm_engine_length_q;
  jh_rate_e arm_engine_rate_q;
  engine_burst_t arm_engine_burst_q;
  engine_burst_t arm_burst;
  logic [LEN_W-1:0] data_symbols;
  logic [LEN_W+1:0] data_symbols_x3;
  logic [LOOP_CLASS_W-1:0] arm_class;

  always_comb begin
    data_symbols = plan_all_arm.entry.length - PREAMBLE_SYMBOLS;
    data_symbols_x3 = (LEN_W + 2)'({data_symbols, 1'b0}) + (LEN_W + 2)'(data_symbols);
    arm_class = length_class(plan_all_arm.entry.length);
    arm_burst.modulation = plan_all_arm.entry.modulation;
    arm_burst.stage1_symbol = ENGINE_COUNT_W'(data_symbols_x3 >> 4);
    arm_burst.stage2_symbol = ENGINE_COUNT_W'(data_symbols_x3 >> 2);
    // code 3 is never armed
    if (plan_all_arm.entry.modulation == MOD_8PSK)
      arm_burst.gains = host_loops_cfg.gains[1][arm_class];
    else if (plan_all_arm.entry.modulation == MOD_16QAM)
      arm_burst.gains = host_loops_cfg.gains[2][arm_class];
    else arm_burst.gains = host_loops_cfg.gains[0][arm_class];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arm_engine_valid_q <= 1'b0;
    else arm_engine_valid_q <= plan_all_arm_valid;
  end

  always_ff @(posedge clk) begin
    if (plan_all_arm_valid) begin
      arm_engine_ctx_q <= plan_all_arm.ctx;
      arm_engine_length_q <= plan_all_arm.entry.length;
      arm_engine_rate_q <= plan_all_arm.entry.rate;
      arm_engine_burst_q <= arm_burst;
    end
  end

  // PIPES
  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    localparam logic [PIPE_W-1:0] PIPE_ID = p;
    logic acq_valid;
    logic load_valid;
    logic arm_valid;
    logic engine_arm_valid;
    logic release_valid;
    logic [SLOTS_PER_PIPE-1:0] mf_engine_ready;
    logic mf_engine_valid;
    mf_sample_t mf_engine_sample;
    logic engine_mf_pop_valid;
    logic [SLOT_W-1:0] engine_mf_pop_slot;

    assign acq_valid = acq_all_valid && acq_all_result.ctx[CTX_W-1:SLOT_W] == PIPE_ID;
    assign load_valid = load_mf_valid && load_mf_ctx[CTX_W-1:SLOT_W] == PIPE_ID;
    assign arm_valid = plan_all_arm_valid && plan_all_arm.ctx[CTX_W-1:SLOT_W] == PIPE_ID;
    assign engine_arm_valid = arm_engine_valid_q && arm_engine_ctx_q[CTX_W-1:SLOT_W] == PIPE_ID;
    assign release_valid = plan_all_release_valid && plan_all_release_ctx[CTX_W-1:SLOT_W] == PIPE_ID;

    jh_loops_mf #(
        .PIPE(PIPE_ID)
    ) u_mf (
        .clk                  (clk),
        .rst_n                (rst_n),
        .load_mf_valid        (load_valid),
        .load_mf_slot         (load_mf_ctx[SLOT_W-1:0]),
        .load_mf_theta        (load_mf_theta),
        .load_mf_step         (load_mf_step),
        .load_mf_first        (load_mf_first),
        .load_mf_target       (load_mf_target),
        .load_mf_frac         (load_mf_frac),
        .plan_mf_arm_valid    (arm_valid),
        .plan_mf_arm_slot     (plan_all_arm.ctx[SLOT_W-1:0]),
        .plan_mf_arm_length   (plan_all_arm.entry.length),
        .plan_mf_release_valid(release_valid),
        .plan_mf_release_slot (plan_all_release_ctx[SLOT_W-1:0]),
        .hold_loops_ready     (hold_loops_ready[p]),
        .hold_loops_valid     (hold_loops_valid[p]),
        .hold_loops_sample    (hold_loops_sample[p]),
        .loops_hold_pop_valid (loops_hold_pop_valid[p]),
        .loops_hold_pop_slot  (loops_hold_pop_slot[p]),
        .engine_mf_pop_valid  (engine_mf_pop_valid),
        .engine_mf_pop_slot   (engine_mf_pop_slot),
        .mf_engine_ready      (mf_engine_ready),
        .mf_engine_valid      (mf_engine_valid),
        .mf_engine_sample     (mf_engine_sample)
    );

    jh_loops_engine #(
        .PIPE(PIPE_ID)
    ) u_engine (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .acq_loops_valid         (acq_valid),
        .acq_loops_result        (acq_all_result),
        .mf_engine_ready         (mf_engine_ready),
        .mf_engine_valid         (mf_engine_valid),
        .mf_engine_sample        (mf_engine_sample),
        .engine_mf_pop_valid     (engine_mf_pop_valid),
        .engine_mf_pop_slot      (engine_mf_pop_slot),
        .plan_loops_arm_valid    (engine_arm_valid),
        .plan_loops_arm_slot     (arm_engine_ctx_q[SLOT_W-1:0]),
        .plan_loops_arm_length   (arm_engine_length_q),
        .plan_loops_arm_rate     (arm_engine_rate_q),
        .plan_loops_arm_burst    (arm_engine_burst_q),
        .plan_loops_release_valid(release_valid),
        .plan_loops_release_slot (plan_all_release_ctx[SLOT_W-1:0]),
        .host_loops_cfg          (host_loops_cfg),
        .loops_demap_valid       (loops_demap_valid[p]),
        .loops_demap_symbol      (loops_demap_symbol[p]),
        .loops_report_valid      (loops_report_valid[p]),
        .loops_report_end        (loops_report_end[p])
    );
  end

endmodule
