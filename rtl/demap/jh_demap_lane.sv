// One demapper lane: symbol queue, max-log LLRs and the decision sums for Es/N0.
module jh_demap_lane
  import jh_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic       [1:0] loops_demap_valid,
    input jh_symbol_t [1:0] loops_demap_symbol,

    input logic                       arm_valid,
    input logic        [   CTX_W-1:0] arm_ctx,
    input logic                       scale_valid,
    input logic        [   CTX_W-1:0] scale_ctx,
    input logic        [        15:0] scale_mant,
    input logic signed [UF_EXP_W-1:0] scale_exp,
    input logic                       scale_saturate,

    output logic          demap_out_valid,
    output jh_llr_group_t demap_out_llr,
    output logic          demap_report_valid,
    output jh_demap_end_t demap_report_end
);

  localparam int LANE_CTX = NUM_CTX / NUM_LANES;
  localparam int LANE_CTX_W = $clog2(LANE_CTX);
  localparam logic [1:0] LANE_ID = LANE[1:0];
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int SCALE_W = 16;
  localparam int PROD_W = SYM_W + SCALE_W + 1;
  localparam int SHIFT_W = 7;
  localparam int SHIFT_BASE = 22;  // 2^13 table scale and 2^9 of SYM_ONE
  localparam int SQUARE_W = 2 * SYM_W;
  localparam int POWER_W = SQUARE_W + 1;
  localparam int PROJ_W = SYM_W + 1;  // |re| + |im|
  localparam int QUAD_W = SYM_W + 2;  // signed quadrature part against the decision
  localparam int POWER_SUM_W = POWER_W + LEN_W - 1;
  localparam int PROJ_SUM_W = PROJ_W + LEN_W - 1;
  localparam int QUAD_SUM_W = QUAD_W + LEN_W - 1;
  localparam int COUNT_W = LEN_W;
  localparam logic [LLR_W-1:0] LLR_POS = LLR_W'(LLR_MAX);
  localparam logic [LLR_W-1:0] LLR_NEG = LLR_W'(-LLR_MAX);

  // SYMBOL QUEUE
  // Both pipes of the lane may deliver in one cycle, and one symbol leaves
  // per cycle; the loops' issue spacing keeps the backlog small.
  jh_symbol_t queue_mem[QUEUE_DEPTH];
  logic [QUEUE_PTR_W:0] queue_count_q;
  logic [QUEUE_PTR_W-1:0] queue_wr_q;
  logic [QUEUE_PTR_W-1:0] queue_rd_q;
  logic [1:0] push_count;
  logic queue_pop;

  assign push_count = 2'(loops_demap_valid[0]) + 2'(loops_demap_valid[1]);
  assign queue_pop  = queue_count_q != '0;

  always_ff @(posedge clk) begin
    if (loops_demap_valid[0]) begin
      queue_mem[queue_wr_q] <= loops_demap_symbol[0];
    end
    if (loops_demap_valid[1]) begin
      queue_mem[queue_wr_q+QUEUE_PTR_W'(loops_demap_valid[0])] <= loops_demap_symbol[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
    end else begin
      queue_count_q <= queue_count_q + (QUEUE_PTR_W + 1)'(push_count)
          - (QUEUE_PTR_W + 1)'(queue_pop);
      queue_wr_q <= queue_wr_q + QUEUE_PTR_W'(push_count);
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
    end
  end

  // PER-CONTEXT SCALE
  logic [LANE_CTX-1:0][SCALE_W-1:0] scale_mant_q;
  logic [LANE_CTX-1:0][UF_EXP_W-1:0] scale_exp_q;
  logic [LANE_CTX-1:0] scale_saturate_q;
  logic scale_write;

  assign scale_write = scale_valid && (scale_ctx[CTX_W-1:LANE_CTX_W] == LANE_ID);

  always_ff @(posedge clk) begin
    if (scale_write) begin
      scale_mant_q[scale_ctx[LANE_CTX_W-1:0]]     <= scale_mant;
      scale_exp_q[scale_ctx[LANE_CTX_W-1:0]]      <= unsigned'(scale_exp);
      scale_saturate_q[scale_ctx[LANE_CTX_W-1:0]] <= scale_saturate;
    end
  end

  // STAGE 1: SYMBOL AND ITS SCALE
  logic s1_valid_q;
  jh_symbol_t s1_symbol_q;
  logic [SCALE_W-1:0] s1_mant_q;
  logic signed [SHIFT_W-1:0] s1_shift_q;
  logic s1_saturate_q;
  jh_symbol_t head;
  logic [LANE_CTX_W-1:0] head_slot;

  assign head = queue_mem[queue_rd_q];
  assign head_slot = head.ctx[LANE_CTX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      s1_symbol_q   <= head;
      s1_mant_q     <= scale_mant_q[head_slot];
      s1_shift_q    <= SHIFT_W'(SHIFT_BASE) + SHIFT_W'(signed'(scale_exp_q[head_slot]));
      s1_saturate_q <= scale_saturate_q[head_slot];
    end
  end

  // STAGE 2: PRODUCTS
  logic s2_valid_q;
  jh_symbol_t s2_symbol_q;
  logic signed [PROD_W-1:0] s2_prod_re_q;
  logic signed [PROD_W-1:0] s2_prod_im_q;
  logic signed [SHIFT_W-1:0] s2_shift_q;
  logic s2_saturate_q;
  logic [SQUARE_W-1:0] s2_square_re_q;
  logic [SQUARE_W-1:0] s2_square_im_q;
  logic [PROJ_W-1:0] s2_proj_q;
  logic signed [QUAD_W-1:0] s2_quad_q;
  logic signed [QUAD_W-1:0] wide_re;
  logic signed [QUAD_W-1:0] wide_im;
  logic signed [QUAD_W-1:0] abs_re;
  logic signed [QUAD_W-1:0] abs_im;

  // The symbol times the conjugate of its hard decision is (proj + j quad) / sqrt(2). A zero
  // rail decides positive.
  assign wide_re = QUAD_W'(s1_symbol_q.data.re);
  assign wide_im = QUAD_W'(s1_symbol_q.data.im);
  assign abs_re  = wide_re < 0 ? -wide_re : wide_re;
  assign abs_im  = wide_im < 0 ? -wide_im : wide_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_symbol_q   <= s1_symbol_q;
      s2_prod_re_q  <= PROD_W'(s1_symbol_q.data.re) * PROD_W'(signed'({1'b0, s1_mant_q}));
      s2_prod_im_q  <= PROD_W'(s1_symbol_q.data.im) * PROD_W'(signed'({1'b0, s1_mant_q}));
      s2_shift_q    <= s1_shift_q;
      s2_saturate_q <= s1_saturate_q;
      s2_square_re_q <= unsigned'(SQUARE_W'(s1_symbol_q.data.re) * SQUARE_W'(s1_symbol_q.data.re));
      s2_square_im_q <= unsigned'(SQUARE_W'(s1_symbol_q.data.im) * SQUARE_W'(s1_symbol_q.data.im));
      s2_proj_q <= PROJ_W'(unsigned'(abs_re + abs_im));
      s2_quad_q <= (wide_re < 0 ? -wide_im : wide_im) - (wide_im < 0 ? -wide_re : wide_re);
    end
  end

  // STAGE 3: ROUNDING
  logic s3_valid_q;
  jh_symbol_t s3_symbol_q;
  logic signed [PROD_W:0] s3_round_re_q;
  logic signed [PROD_W:0] s3_round_im_q;
  logic [4:0] s3_shift_q;
  logic s3_saturate_q;  // shift of zero or less: any nonzero product saturates
  logic s3_zero_q;  // shift past the product: the LLR rounds to zero
  logic [POWER_W-1:0] s3_power_q;
  logic [PROJ_W-1:0] s3_proj_q;
  logic signed [QUAD_W-1:0] s3_quad_q;
  logic [PROD_W:0] round_half;

  always_comb begin
    round_half = '0;
    if (s2_shift_q > 0 && s2_shift_q <= SHIFT_W'(PROD_W)) begin
      round_half[5'(unsigned'(s2_shift_q-1))] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_symbol_q   <= s2_symbol_q;
      s3_round_re_q <= (PROD_W + 1)'(s2_prod_re_q) + signed'(round_half);
      s3_round_im_q <= (PROD_W + 1)'(s2_prod_im_q) + signed'(round_half);
      s3_shift_q    <= 5'(unsigned'(s2_shift_q));
      s3_saturate_q <= s2_saturate_q || s2_shift_q <= 0;
      s3_zero_q     <= !s2_saturate_q && s2_shift_q > SHIFT_W'(PROD_W);
      s3_power_q    <= POWER_W'(s2_square_re_q) + POWER_W'(s2_square_im_q);
      s3_proj_q     <= s2_proj_q;
      s3_quad_q     <= s2_quad_q;
    end
  end

  // STAGE 4: SHIFT, SATURATION AND ERROR ENERGY
  function automatic logic [LLR_W-1:0] llr_of(logic signed [PROD_W:0] rounded, logic [4:0] shift,
                                              logic saturate, logic zero, logic sign_negative,
                                              logic value_zero);
    logic signed [PROD_W:0] shifted;
    shifted = rounded >>> shift;
    if (value_zero || zero) begin
      return '0;
    end else if (saturate) begin
      return sign_negative ? LLR_NEG : LLR_POS;
    end else if (shifted > (PROD_W + 1)'(LLR_MAX)) begin
      return LLR_POS;
    end else if (shifted < -(PROD_W + 1)'(LLR_MAX)) begin
      return LLR_NEG;
    end
    return unsigned'(shifted[LLR_W-1:0]);
  endfunction

  logic [LANE_CTX-1:0][POWER_SUM_W-1:0] power_sum_q;
  logic [LANE_CTX-1:0][PROJ_SUM_W-1:0] proj_sum_q;
  logic [LANE_CTX-1:0][QUAD_SUM_W-1:0] quad_sum_q;
  logic [LANE_CTX-1:0][COUNT_W-1:0] count_q;
  logic [LANE_CTX_W-1:0] s3_slot;
  logic [POWER_SUM_W-1:0] power_sum_next;
  logic [PROJ_SUM_W-1:0] proj_sum_next;
  logic signed [QUAD_SUM_W-1:0] quad_sum_next;
  logic [COUNT_W-1:0] count_next;

  assign s3_slot = s3_symbol_q.ctx[LANE_CTX_W-1:0];
  assign power_sum_next = power_sum_q[s3_slot] + POWER_SUM_W'(s3_power_q);
  assign proj_sum_next = proj_sum_q[s3_slot] + PROJ_SUM_W'(s3_proj_q);
  assign quad_sum_next = signed'(quad_sum_q[s3_slot]) + QUAD_SUM_W'(s3_quad_q);
  assign count_next = count_q[s3_slot] + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_sum_q <= '0;
      proj_sum_q  <= '0;
      quad_sum_q  <= '0;
      count_q     <= '0;
    end else begin
      for (int slot = 0; slot < LANE_CTX; slot++) begin
        if (arm_valid && arm_ctx == {LANE_ID, LANE_CTX_W'(unsigned'(slot))}) begin
          power_sum_q[slot] <= '0;
          proj_sum_q[slot]  <= '0;
          quad_sum_q[slot]  <= '0;
          count_q[slot]     <= '0;
        end else if (s3_valid_q && s3_slot == LANE_CTX_W'(unsigned'(slot))) begin
          power_sum_q[slot] <= power_sum_next;
          proj_sum_q[slot]  <= proj_sum_next;
          quad_sum_q[slot]  <= unsigned'(quad_sum_next);
          count_q[slot]     <= count_next;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_out_valid <= 1'b0;
    end else begin
      demap_out_valid <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      demap_out_llr.ctx <= s3_symbol_q.ctx;
      demap_out_llr.first <= s3_symbol_q.first;
      demap_out_llr.last <= s3_symbol_q.last;
      demap_out_llr.count <= 3'd2;
      demap_out_llr.llr[0] <= llr_of(
          s3_round_re_q,
          s3_shift_q,
          s3_saturate_q,
          s3_zero_q,
          s3_symbol_q.data.re < 0,
          s3_symbol_q.data.re == 0
      );
      demap_out_llr.llr[1] <= llr_of(
          s3_round_im_q,
          s3_shift_q,
          s3_saturate_q,
          s3_zero_q,
          s3_symbol_q.data.im < 0,
          s3_symbol_q.data.im == 0
      );
      demap_out_llr.llr[3:2] <= '0;
    end
  end

  // ES/N0 AT THE LAST SYMBOL
  jh_demap_esn0 #(
      .POWER_SUM_W(POWER_SUM_W),
      .PROJ_SUM_W (PROJ_SUM_W),
      .QUAD_SUM_W (QUAD_SUM_W),
      .COUNT_W    (COUNT_W)
  ) u_esn0 (
      .clk               (clk),
      .rst_n             (rst_n),
      .end_valid         (s3_valid_q && s3_symbol_q.last),
      .end_ctx           (s3_symbol_q.ctx),
      .end_power_sum     (power_sum_next),
      .end_proj_sum      (proj_sum_next),
      .end_quad_sum      (quad_sum_next),
      .end_count         (count_next),
      .demap_report_valid(demap_report_valid),
      .demap_report_end  (demap_report_end)
  );

endmodule
