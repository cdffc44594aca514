// One loop engine: fine interpolator, carrier NCO, digital gain and the three loops of eight contexts.
module jh_loops_engine
  import jh_pkg::*;
  import jh_loops_pkg::*;
#(
    parameter logic [PIPE_W-1:0] PIPE = '0
) (
    input logic clk,
    input logic rst_n,

    input logic           acq_loops_valid,  // result for a context of this pipe
    // the engine takes the context number, frequency and gain of a result
    // verilator lint_off UNUSEDSIGNAL
    input jh_acq_result_t acq_loops_result,
    // verilator lint_on UNUSEDSIGNAL

    input logic       [SLOTS_PER_PIPE-1:0] mf_engine_ready,
    input logic                            mf_engine_valid,
    // only the data and last flag of a sample are used
    // verilator lint_off UNUSEDSIGNAL
    input mf_sample_t                      mf_engine_sample,
    // verilator lint_on UNUSEDSIGNAL

    output logic              engine_mf_pop_valid,
    output logic [SLOT_W-1:0] engine_mf_pop_slot,

    input logic                       plan_loops_arm_valid,   // arm for a context of this pipe
    input logic          [SLOT_W-1:0] plan_loops_arm_slot,
    input logic          [ LEN_W-1:0] plan_loops_arm_length,
    input jh_rate_e                   plan_loops_arm_rate,
    input engine_burst_t              plan_loops_arm_burst,

    input logic              plan_loops_release_valid,
    input logic [SLOT_W-1:0] plan_loops_release_slot,

    // the gains table is read at arming, outside the engine
    // verilator lint_off UNUSEDSIGNAL
    input jh_cfg_loops_t host_loops_cfg,
    // verilator lint_on UNUSEDSIGNAL

    output logic         loops_demap_valid,
    output jh_symbol_t   loops_demap_symbol,
    output logic         loops_report_valid,
    output jh_loop_end_t loops_report_end
);
  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int COUNT_W = ENGINE_COUNT_W;
  localparam int S_W = ENGINE_S_W;
  localparam logic [COUNT_W-1:0] FIRST_DATA = 13;  // sample number of the first data symbol
  localparam logic [COUNT_W-1:0] PREAMBLE_SAMPLES = COUNT_W'(2 * PREAMBLE_LEN - 12);

  // CONTEXT STATE
  logic [SLOTS-1:0][LEN_W-1:0] length_q;
  logic [SLOTS-1:0][RATE_W-1:0] rate_q;
  engine_burst_t [SLOTS-1:0] burst_q;
  jh_loop_gains_t [SLOTS-1:0] slot_gains;

  // SCHEDULER
  logic issue_valid;
  logic issue_pad;
  logic [COUNT_W-1:0] pop_index;
  logic pop_last;
  logic [SLOT_W-1:0] load_slot;
  logic feed_end_valid;
  logic [ENGINE_STAGES-1:0] valid_q;
  engine_tag_t [ENGINE_STAGES-1:0] tag_q;

  assign load_slot = acq_loops_result.ctx[SLOT_W-1:0];

  jh_loops_sched #(
      .COUNT_W(COUNT_W)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(acq_loops_valid),
      .load_slot(load_slot),
      .load_total({length_q[load_slot], 1'b0} - PREAMBLE_SAMPLES),
      .stop_valid(plan_loops_release_valid),
      .stop_slot(plan_loops_release_slot),
      .feed_end_valid(feed_end_valid),
      .feed_end_slot(tag_q[1].slot),
      .mf_engine_ready(mf_engine_ready),
      .engine_mf_pop_valid(engine_mf_pop_valid),
      .engine_mf_pop_slot(engine_mf_pop_slot),
      .issue_valid(issue_valid),
      .issue_pad(issue_pad),
      .pop_index(pop_index),
      .pop_last(pop_last)
  );

  // BURST SETTINGS AT ARMING
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (plan_loops_arm_valid && plan_loops_arm_slot == SLOT_W'(s)) begin
        length_q[s] <= plan_loops_arm_length;
        rate_q[s]   <= plan_loops_arm_rate;
        burst_q[s]  <= plan_loops_arm_burst;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) slot_gains[s] = burst_q[s].gains;
  end

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[ENGINE_STAGES-2:0], issue_valid};
  end

  assign feed_end_valid = valid_q[1] && !tag_q[1].pad && mf_engine_sample.last;

  engine_tag_t tag_in;
  mf_cplx_t arrival;  // sample of the issue, zero for padding

  assign arrival = tag_q[1].pad ? '0 : mf_engine_sample.data;

  logic [COUNT_W-1:0] symbol_index;
  logic [COUNT_W-1:0] stage1_symbol;
  logic [COUNT_W-1:0] stage2_symbol;

  assign symbol_index  = (pop_index - FIRST_DATA) >> 1;
  assign stage1_symbol = burst_q[engine_mf_pop_slot].stage1_symbol;
  assign stage2_symbol = burst_q[engine_mf_pop_slot].stage2_symbol;

  always_comb begin
    tag_in.slot   = engine_mf_pop_slot;
    tag_in.index  = pop_index;
    tag_in.strobe = pop_index[0];
    tag_in.update = pop_index[0] && pop_index >= FIRST_DATA;
    tag_in.first  = pop_index == FIRST_DATA;
    tag_in.last   = pop_last;
    tag_in.pad    = issue_pad;
    if (symbol_index < stage1_symbol) tag_in.stage = 2'd0;
    else if (symbol_index < stage2_symbol) tag_in.stage = 2'd1;
    else tag_in.stage = 2'd2;
    tag_in.quad_close = symbol_index == stage1_symbol;
    tag_in.modulation = burst_q[engine_mf_pop_slot].modulation;
  end

  always_ff @(posedge clk) begin
    if (issue_valid) tag_q[0] <= tag_in;
    for (int unsigned i = 1; i < ENGINE_STAGES; i++) begin
      if (valid_q[i-1]) tag_q[i] <= tag_q[i-1];
    end
  end

  // LOOP FILTERS
  logic [31:0] update_interp_theta_s0;
  logic signed [ENGINE_TAUS_W-1:0] update_interp_tau_s0;
  logic [ENGINE_GM_W-1:0] update_interp_gm_s1;
  logic signed [UF_EXP_W-1:0] update_interp_gexp_s4;
  logic signed [UF_EXP_W-1:0] update_detect_gexp_s5;
  logic [31:0] update_report_freq_s8;
  engine_error_t detect_update_error_s7;

  jh_loops_update u_update (
      .clk           (clk),
      .issue_valid   (issue_valid),
      .issue_slot    (engine_mf_pop_slot),
      .load_valid    (acq_loops_valid),
      .load_slot     (load_slot),
      .load_freq     (acq_loops_result.freq),
      .load_gain     (acq_loops_result.gain),
      .valid_q       (valid_q),
      .tag_q         (tag_q),
      .host_loops_cfg(host_loops_cfg),
      .slot_gains    (slot_gains),
      .error_s7      (detect_update_error_s7),
      .theta_s0      (update_interp_theta_s0),
      .tau_s0        (update_interp_tau_s0),
      .gm_s1         (update_interp_gm_s1),
      .gexp_s4       (update_interp_gexp_s4),
      .gexp_s5       (update_detect_gexp_s5),
      .report_freq   (update_report_freq_s8)
  );

  // INTERPOLATOR AND ROTATOR
  engine_y_t interp_detect_sample;
  engine_y_t interp_detect_sample_s3;
  engine_s_t interp_detect_norm_next;
  engine_s_t interp_detect_norm_s6;

  jh_loops_interp u_interp (
      .clk        (clk),
      .issue_valid(issue_valid),
      .issue_slot (engine_mf_pop_slot),
      .load_valid (acq_loops_valid),
      .load_slot  (load_slot),
      .valid_q    (valid_q),
      .tag_q      (tag_q),
      .arrival    (arrival),
      .theta_s0   (update_interp_theta_s0),
      .tau_s0     (update_interp_tau_s0),
      .gm_s1      (update_interp_gm_s1),
      .gexp_s4    (update_interp_gexp_s4),
      .sample     (interp_detect_sample),
      .sample_s3  (interp_detect_sample_s3),
      .norm_next  (interp_detect_norm_next),
      .norm_s6    (interp_detect_norm_s6)
  );

  // DETECTORS
  jh_loops_detect u_detect (
      .clk        (clk),
      .issue_valid(issue_valid),
      .issue_slot (engine_mf_pop_slot),
      .load_valid (acq_loops_valid),
      .load_slot  (load_slot),
      .valid_q    (valid_q),
      .tag_q      (tag_q),
      .quad_enable(host_loops_cfg.quad_enable),
      .sample     (interp_detect_sample),
      .sample_s3  (interp_detect_sample_s3),
      .norm_next  (interp_detect_norm_next),
      .gexp_s5    (update_detect_gexp_s5),
      .error_s7   (detect_update_error_s7)
  );

  // SYMBOL OUTPUT
  logic signed [SYM_W-1:0] sym_re;
  logic signed [SYM_W-1:0] sym_im;

  function automatic logic signed [SYM_W-1:0] round_symbol(logic signed [S_W-1:0] value);
    logic signed [S_W-3:0] rounded;
    rounded = (S_W - 2)'(((S_W + 1)'(value) + (S_W + 1)'(4)) >>> 3);
    if (rounded > (S_W - 2)'((1 << (SYM_W - 1)) - 1)) return SYM_W'((1 << (SYM_W - 1)) - 1);
    if (rounded < -(S_W - 2)'((1 << (SYM_W - 1)) - 1)) return -SYM_W'((1 << (SYM_W - 1)) - 1);
    return SYM_W'(rounded);
  endfunction

  assign sym_re = round_symbol(interp_detect_norm_s6.re);
  assign sym_im = round_symbol(interp_detect_norm_s6.im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loops_demap_valid <= 1'b0;
    end else begin
      loops_demap_valid <= valid_q[6] && tag_q[6].update;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6] && tag_q[6].update) begin
      loops_demap_symbol.ctx   <= {PIPE, tag_q[6].slot};
      loops_demap_symbol.first <= tag_q[6].first;
      loops_demap_symbol.last  <= tag_q[6].last;
      if (tag_q[6].pad) begin
        loops_demap_symbol.data <= '0;
      end else begin
        loops_demap_symbol.data.re <= sym_re;
        loops_demap_symbol.data.im <= sym_im;
      end
    end
  end

  // FREQUENCY REPORT
  jh_loops_report #(
      .PIPE(PIPE)
  ) u_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (valid_q[8] && tag_q[8].last),
      .in_slot           (tag_q[8].slot),
      .in_freq           (update_report_freq_s8),
      .in_rate           (rate_q[tag_q[8].slot]),
      .loops_report_valid(loops_report_valid),
      .loops_report_end  (loops_report_end)
  );

endmodule
