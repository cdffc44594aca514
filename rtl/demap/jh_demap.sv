// Soft demapper: one lane per pair of loop pipes.
module jh_demap
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [NUM_PIPES-1:0] loops_demap_valid,
    input jh_symbol_t [NUM_PIPES-1:0] loops_demap_symbol,

    // Broadcast commands, of which the demapper takes a few fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           acq_all_valid,
    input jh_acq_result_t acq_all_result,

    input logic    plan_all_arm_valid,
    input jh_arm_t plan_all_arm,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic          [NUM_LANES-1:0] demap_out_valid,
    output jh_llr_group_t [NUM_LANES-1:0] demap_out_llr,
    output logic          [NUM_LANES-1:0] demap_report_valid,
    output jh_demap_end_t [NUM_LANES-1:0] demap_report_end
);

  localparam int RECIP_W = 16;
  localparam int RECIP_INDEX_W = 7;
  localparam int MODULATIONS = 3;

  // LLR SCALE FROM THE NOISE ESTIMATE
  // The scale of each modulation over the noise is kept as a table mantissa
  // and the noise exponent, and the lane takes the column of its context's
  // modulation. A noise mantissa without its leading one is taken as zero
  // noise and saturates every LLR.
  logic [MODULATIONS-1:0][RECIP_W-1:0] recip_value;
  logic noise_valid_q;
  logic [CTX_W-1:0] noise_ctx_q;
  jh_ufloat_t noise_q;
  logic scale_valid_q;
  logic [CTX_W-1:0] scale_ctx_q;
  logic [MODULATIONS-1:0][RECIP_W-1:0] scale_mant_q;
  logic signed [UF_EXP_W-1:0] scale_exp_q;
  logic scale_saturate_q;

  // The noise estimate is registered ahead of the table, because the
  // broadcast arrives late in the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_valid_q <= 1'b0;
      scale_valid_q <= 1'b0;
    end else begin
      noise_valid_q <= acq_all_valid;
      scale_valid_q <= noise_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (acq_all_valid) begin
      noise_ctx_q <= acq_all_result.ctx;
      noise_q     <= acq_all_result.noise;
    end
  end

  jh_demap_recip_rom u_recip_rom (
      .index(noise_q.mant[UF_MANT_W-2-:RECIP_INDEX_W]),
      .value(recip_value)
  );

  always_ff @(posedge clk) begin
    if (noise_valid_q) begin
      scale_ctx_q      <= noise_ctx_q;
      scale_mant_q     <= recip_value;
      scale_exp_q      <= noise_q.exponent;
      scale_saturate_q <= !noise_q.mant[UF_MANT_W-1];
    end
  end

  // CONTEXT ARMING
  logic arm_valid_q;
  logic [CTX_W-1:0] arm_ctx_q;
  jh_mod_e arm_modulation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_q <= 1'b0;
    end else begin
      arm_valid_q <= plan_all_arm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_all_arm_valid) begin
      arm_ctx_q <= plan_all_arm.ctx;
      arm_modulation_q <= plan_all_arm.entry.modulation;
    end
  end

  // LANES
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    jh_demap_lane #(
        .LANE(lane)
    ) u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .loops_demap_valid (loops_demap_valid[2*lane+:2]),
        .loops_demap_symbol(loops_demap_symbol[2*lane+:2]),
        .arm_valid         (arm_valid_q),
        .arm_ctx           (arm_ctx_q),
        .arm_modulation    (arm_modulation_q),
        .scale_valid       (scale_valid_q),
        .scale_ctx         (scale_ctx_q),
        .scale_mant        (scale_mant_q),
        .scale_exp         (scale_exp_q),
        .scale_saturate    (scale_saturate_q),
        .demap_out_valid   (demap_out_valid[lane]),
        .demap_out_llr     (demap_out_llr[lane]),
        .demap_report_valid(demap_report_valid[lane]),
        .demap_report_end  (demap_report_end[lane])
    );
  end

endmodule
