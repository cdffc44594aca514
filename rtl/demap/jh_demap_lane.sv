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

    input logic                             arm_valid,
    input logic        [   CTX_W-1:0]       arm_ctx,
    input jh_mod_e                          arm_modulation,
    input logic                             scale_valid,
    input logic        [   CTX_W-1:0]       scale_ctx,
    input logic        [         2:0][15:0] scale_mant,      // by modulation code
    input logic signed [UF_EXP_W-1:0]       scale_exp,
    input logic                             scale_saturate,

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
  localparam int SHIFT_W = 7;
  localparam int MAG_W = SYM_W;  // |re| and |im|, up to 2048
  localparam logic [LLR_W-1:0] LLR_POS = LLR_W'(LLR_MAX);

  // LLR arguments
  // Each LLR is an unsigned argument times the context's scale, with the sign kept apart. The
  // shift bases hold the table's power of two, the 2^9 of SYM_ONE and the argument's own
  // fraction bits.
  localparam int ARG_W = 19;
  localparam int PROD_W = ARG_W + SCALE_W;
  localparam int SHIFT_BASE_QPSK = 22;
  localparam int SHIFT_BASE_8PSK = 30;
  localparam int SHIFT_BASE_16QAM = 29;
  localparam int PSK_COS = 169;  // 8PSK point in integers, 169 + 70j at pi/8 within 1.1e-5 rad
  localparam int PSK_SIN = 70;
  localparam logic [ARG_W-1:0] PSK_INNER = ARG_W'(2 * PSK_SIN);
  localparam logic [ARG_W-1:0] PSK_SUM = ARG_W'(PSK_COS + PSK_SIN);
  localparam logic [ARG_W-1:0] PSK_DIFF = ARG_W'(PSK_COS - PSK_SIN);
  localparam logic [ARG_W-1:0] QAM_EDGE = 20724;  // 2 d SYM_ONE with six fraction bits

  // Es/N0 decision terms
  // The decisions are integer points: QPSK +-1 +-1j, 16QAM a + cj with a and c from +-1 and +-3,
  // and 8PSK the sign and order changes of 33461 + 13860j, whose angle is pi/8 within 2.7e-10
  // rad. The ratio does not depend on the points' scale.
  localparam int WEIGHT_W = 31;  // |D|^2
  localparam int REAL_W = 27;  // Re(y D*) and each rail's share of it, never negative
  localparam int IMAG_W = 27;  // Im(y D*), signed
  localparam logic [REAL_W-1:0] ES_PSK_COS = 33461;
  localparam logic [REAL_W-1:0] ES_PSK_SIN = 13860;
  localparam logic [WEIGHT_W-1:0] ES_PSK_WEIGHT = 1_311_738_121;  // 33461^2 + 13860^2
  localparam logic [REAL_W-1:0] ES_QAM_OUTER = 3;
  localparam logic [REAL_W-1:0] ES_QAM_INNER = 1;
  localparam logic [WEIGHT_W-1:0] ES_QAM_OUTER_WEIGHT = 9;
  localparam logic [WEIGHT_W-1:0] ES_QAM_INNER_WEIGHT = 1;
  localparam logic [WEIGHT_W-1:0] ES_QPSK_WEIGHT = 2;
  localparam int SQUARE_W = 2 * SYM_W;
  localparam int POWER_W = SQUARE_W + 1;
  localparam int POWER_SUM_W = POWER_W + LEN_W - 1;
  localparam int WEIGHT_SUM_W = WEIGHT_W + LEN_W - 1;
  localparam int REAL_SUM_W = REAL_W + LEN_W - 1;
  localparam int IMAG_SUM_W = IMAG_W + LEN_W - 1;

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

  // PER-CONTEXT MODULATION AND SCALE
  // The modulation is taken at arming, and the scale column of that
  // modulation when acquisition's noise arrives later in the burst.
  jh_mod_e [LANE_CTX-1:0] modulation_q;
  logic [LANE_CTX-1:0][SCALE_W-1:0] scale_mant_q;
  logic [LANE_CTX-1:0][UF_EXP_W-1:0] scale_exp_q;
  logic [LANE_CTX-1:0] scale_saturate_q;
  logic arm_write;
  logic scale_write;
  logic [LANE_CTX_W-1:0] scale_slot;
  jh_mod_e scale_modulation;

  assign arm_write = arm_valid && (arm_ctx[CTX_W-1:LANE_CTX_W] == LANE_ID);
  assign scale_write = scale_valid && (scale_ctx[CTX_W-1:LANE_CTX_W] == LANE_ID);
  assign scale_slot = scale_ctx[LANE_CTX_W-1:0];
  assign scale_modulation = modulation_q[scale_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < LANE_CTX; slot++) begin
        modulation_q[slot] <= MOD_QPSK;
      end
    end else if (arm_write) begin
      modulation_q[arm_ctx[LANE_CTX_W-1:0]] <= arm_modulation;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_write) begin
      scale_mant_q[scale_slot] <= scale_modulation == MOD_8PSK ? scale_mant[MOD_8PSK]
          : scale_modulation == MOD_16QAM ? scale_mant[MOD_16QAM] : scale_mant[MOD_QPSK];
      scale_exp_q[scale_slot] <= unsigned'(scale_exp);
      scale_saturate_q[scale_slot] <= scale_saturate;
    end
  end

  // STAGE 1: SYMBOL, MAGNITUDES AND SCALE
  logic s1_valid_q;
  jh_symbol_t s1_symbol_q;
  jh_mod_e s1_modulation_q;
  logic [MAG_W-1:0] s1_mag_re_q;
  logic [MAG_W-1:0] s1_mag_im_q;
  logic [SCALE_W-1:0] s1_mant_q;
  logic signed [SHIFT_W-1:0] s1_shift_q;
  logic s1_saturate_q;
  jh_symbol_t head;
  logic [LANE_CTX_W-1:0] head_slot;
  jh_mod_e head_modulation;
  logic signed [SHIFT_W-1:0] head_shift_base;

  assign head = queue_mem[queue_rd_q];
  assign head_slot = head.ctx[LANE_CTX_W-1:0];
  assign head_modulation = modulation_q[head_slot];

  assign head_shift_base = head_modulation == MOD_8PSK ? SHIFT_W'(SHIFT_BASE_8PSK)
      : head_modulation == MOD_16QAM ? SHIFT_W'(SHIFT_BASE_16QAM) : SHIFT_W'(SHIFT_BASE_QPSK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      s1_symbol_q <= head;
      s1_modulation_q <= head_modulation;
      s1_mag_re_q <= unsigned'(head.data.re < 0 ? -head.data.re : head.data.re);
      s1_mag_im_q <= unsigned'(head.data.im < 0 ? -head.data.im : head.data.im);
      s1_mant_q <= scale_mant_q[head_slot];
      s1_shift_q <= head_shift_base + SHIFT_W'(signed'(scale_exp_q[head_slot]));
      s1_saturate_q <= scale_saturate_q[head_slot];
    end
  end

  // STAGE 2: LLR ARGUMENTS AND DECISION TERMS
  // 8PSK: the max-log difference of b0 is 2 s |u| while |u| <= |v| and
  // (c + s) |u| - (c - s) |v| beyond, b1 the same in v, and b2 is
  // (c - s) (|u| - |v|), with c + js the point at pi/8. 16QAM: b0 is u while
  // |u| <= 2d and 2 u - 2d sgn(u) beyond, b2 is 2d - |u|. A zero rail decides
  // positive. The decision terms leave as one product of each rail, which the
  // next stage adds.
  logic s2_valid_q;
  logic [CTX_W-1:0] s2_ctx_q;
  logic s2_first_q;
  logic s2_last_q;
  logic [2:0] s2_count_q;
  logic [MAX_BITS_PER_SYM-1:0][ARG_W-1:0] s2_arg_q;
  logic [MAX_BITS_PER_SYM-1:0] s2_negative_q;
  logic [SCALE_W-1:0] s2_mant_q;
  logic signed [SHIFT_W-1:0] s2_shift_q;
  logic s2_saturate_q;
  logic [WEIGHT_W-1:0] s2_weight_q;
  logic [1:0][REAL_W-1:0] s2_real_q;  // the in-phase and quadrature rails' shares
  logic [1:0][REAL_W-1:0] s2_imag_q;
  logic s2_imag_flip_q;  // one rail negative: the quadrature term changes sign
  logic [LANE_CTX-1:0] s2_slot_hot;
  logic [SQUARE_W-1:0] s2_square_re_q;
  logic [SQUARE_W-1:0] s2_square_im_q;

  logic [MAX_BITS_PER_SYM-1:0][ARG_W-1:0] arg;
  logic [MAX_BITS_PER_SYM-1:0] negative;
  logic [2:0] count;
  logic [WEIGHT_W-1:0] weight;
  logic [1:0][REAL_W-1:0] real_term;
  logic [1:0][REAL_W-1:0] imag_term;
  logic [ARG_W-1:0] mag_re;
  logic [ARG_W-1:0] mag_im;
  logic re_not_above_im;
  logic im_not_above_re;
  logic re_outer;
  logic im_outer;
  logic [REAL_W-1:0] psk_cos_re;
  logic [REAL_W-1:0] psk_sin_re;
  logic [REAL_W-1:0] psk_cos_im;
  logic [REAL_W-1:0] psk_sin_im;

  assign mag_re = ARG_W'(s1_mag_re_q);
  assign mag_im = ARG_W'(s1_mag_im_q);
  assign re_not_above_im = s1_mag_re_q <= s1_mag_im_q;
  assign im_not_above_re = s1_mag_im_q <= s1_mag_re_q;
  assign re_outer = (mag_re << 6) > QAM_EDGE;
  assign im_outer = (mag_im << 6) > QAM_EDGE;
  assign psk_cos_re = ES_PSK_COS * REAL_W'(s1_mag_re_q);
  assign psk_sin_re = ES_PSK_SIN * REAL_W'(s1_mag_re_q);
  assign psk_cos_im = ES_PSK_COS * REAL_W'(s1_mag_im_q);
  assign psk_sin_im = ES_PSK_SIN * REAL_W'(s1_mag_im_q);

  always_comb begin
    arg = '0;
    negative = '0;
    negative[0] = s1_symbol_q.data.re < 0;
    negative[1] = s1_symbol_q.data.im < 0;
    if (s1_modulation_q == MOD_8PSK) begin
      count = 3'd3;
      arg[0] = re_not_above_im ? PSK_INNER * mag_re : PSK_SUM * mag_re - PSK_DIFF * mag_im;
      arg[1] = im_not_above_re ? PSK_INNER * mag_im : PSK_SUM * mag_im - PSK_DIFF * mag_re;
      arg[2] = PSK_DIFF * (im_not_above_re ? mag_re - mag_im : mag_im - mag_re);
      negative[2] = !im_not_above_re;
      weight = ES_PSK_WEIGHT;
      real_term[0] = im_not_above_re ? psk_cos_re : psk_sin_re;
      real_term[1] = im_not_above_re ? psk_sin_im : psk_cos_im;
      imag_term[0] = im_not_above_re ? psk_sin_re : psk_cos_re;
      imag_term[1] = im_not_above_re ? psk_cos_im : psk_sin_im;
    end else if (s1_modulation_q == MOD_16QAM) begin
      count = 3'd4;
      arg[0] = re_outer ? (mag_re << 7) - QAM_EDGE : mag_re << 6;
      arg[1] = im_outer ? (mag_im << 7) - QAM_EDGE : mag_im << 6;
      arg[2] = re_outer ? (mag_re << 6) - QAM_EDGE : QAM_EDGE - (mag_re << 6);
      arg[3] = im_outer ? (mag_im << 6) - QAM_EDGE : QAM_EDGE - (mag_im << 6);
      negative[2] = re_outer;
      negative[3] = im_outer;
      weight = (re_outer ? ES_QAM_OUTER_WEIGHT : ES_QAM_INNER_WEIGHT)
            + (im_outer ? ES_QAM_OUTER_WEIGHT : ES_QAM_INNER_WEIGHT);
      real_term[0] = (re_outer ? ES_QAM_OUTER : ES_QAM_INNER) * REAL_W'(s1_mag_re_q);
      real_term[1] = (im_outer ? ES_QAM_OUTER : ES_QAM_INNER) * REAL_W'(s1_mag_im_q);
      imag_term[0] = (im_outer ? ES_QAM_OUTER : ES_QAM_INNER) * REAL_W'(s1_mag_re_q);
      imag_term[1] = (re_outer ? ES_QAM_OUTER : ES_QAM_INNER) * REAL_W'(s1_mag_im_q);
    end else begin
      count = 3'd2;
      arg[0] = mag_re;
      arg[1] = mag_im;
      weight = ES_QPSK_WEIGHT;
      real_term[0] = REAL_W'(s1_mag_re_q);
      real_term[1] = REAL_W'(s1_mag_im_q);
      imag_term[0] = REAL_W'(s1_mag_re_q);
      imag_term[1] = REAL_W'(s1_mag_im_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_ctx_q <= s1_symbol_q.ctx;
      s2_first_q <= s1_symbol_q.first;
      s2_last_q <= s1_symbol_q.last;
      s2_count_q <= count;
      s2_arg_q <= arg;
      s2_negative_q <= negative;
      s2_mant_q <= s1_mant_q;
      s2_shift_q <= s1_shift_q;
      s2_saturate_q <= s1_saturate_q;
      s2_weight_q <= weight;
      s2_real_q <= real_term;
      s2_imag_q <= imag_term;
      s2_imag_flip_q <= (s1_symbol_q.data.re < 0) != (s1_symbol_q.data.im < 0);
      s2_square_re_q <= SQUARE_W'(s1_mag_re_q) * SQUARE_W'(s1_mag_re_q);
      s2_square_im_q <= SQUARE_W'(s1_mag_im_q) * SQUARE_W'(s1_mag_im_q);
    end
  end

  always_comb begin
    s2_slot_hot = '0;
    s2_slot_hot[s2_ctx_q[LANE_CTX_W-1:0]] = 1'b1;
  end

  // STAGE 3: PRODUCTS
  // Each argument is multiplied by the scale in two halves of ARG_LOW_W and
  // ARG_W - ARG_LOW_W bits.
  localparam int ARG_LOW_W = 10;

  logic s3_valid_q;
  logic [CTX_W-1:0] s3_ctx_q;
  logic s3_first_q;
  logic s3_last_q;
  logic [2:0] s3_count_q;
  logic [MAX_BITS_PER_SYM-1:0][ARG_LOW_W+SCALE_W-1:0] s3_prod_lo_q;
  logic [MAX_BITS_PER_SYM-1:0][ARG_W-ARG_LOW_W+SCALE_W-1:0] s3_prod_hi_q;
  logic [MAX_BITS_PER_SYM-1:0] s3_negative_q;
  logic [MAX_BITS_PER_SYM-1:0] s3_arg_zero_q;
  logic [PROD_W-1:0] s3_half_q;  // half a step at the shift
  logic [PROD_W-1:0] s3_below_q;  // the bits under half a step
  logic [SHIFT_W-2:0] s3_shift_q;
  logic s3_saturate_q;  // shift of zero or less: any nonzero product saturates
  logic s3_zero_q;  // shift past the product: the LLR rounds to zero
  logic [WEIGHT_W-1:0] s3_weight_q;
  logic [REAL_W-1:0] s3_real_q;  // Re(y D*)
  logic signed [IMAG_W-1:0] s3_imag_q;  // Im(y D*)
  logic [LANE_CTX-1:0] s3_slot_hot_q;  // the symbol's slot, one-hot for the sums
  logic [POWER_W-1:0] s3_power_q;
  logic [PROD_W-1:0] half;

  always_comb begin
    half = '0;
    if (s2_shift_q > 0 && s2_shift_q <= SHIFT_W'(PROD_W)) begin
      half[6'(unsigned'(s2_shift_q-1))] = 1'b1;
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
      s3_ctx_q   <= s2_ctx_q;
      s3_first_q <= s2_first_q;
      s3_last_q  <= s2_last_q;
      s3_count_q <= s2_count_q;
      for (int i = 0; i < MAX_BITS_PER_SYM; i++) begin
        s3_prod_lo_q[i] <= (ARG_LOW_W + SCALE_W)'(s2_arg_q[i][ARG_LOW_W-1:0])
            * (ARG_LOW_W + SCALE_W)'(s2_mant_q);
        s3_prod_hi_q[i] <= (ARG_W - ARG_LOW_W + SCALE_W)'(s2_arg_q[i][ARG_W-1:ARG_LOW_W])
            * (ARG_W - ARG_LOW_W + SCALE_W)'(s2_mant_q);
        s3_arg_zero_q[i] <= s2_arg_q[i] == '0;
      end
      s3_negative_q <= s2_negative_q;
      s3_half_q <= half;
      s3_below_q <= half - 1'b1;
      s3_shift_q <= (SHIFT_W - 1)'(unsigned'(s2_shift_q));
      s3_saturate_q <= s2_saturate_q || s2_shift_q <= 0;
      s3_zero_q <= !s2_saturate_q && s2_shift_q > SHIFT_W'(PROD_W);
      s3_weight_q <= s2_weight_q;
      s3_real_q <= s2_real_q[0] + s2_real_q[1];
      s3_imag_q      <= s2_imag_flip_q ? signed'(s2_imag_q[0] - s2_imag_q[1])
          : signed'(s2_imag_q[1] - s2_imag_q[0]);
      s3_slot_hot_q <= s2_slot_hot;
      s3_power_q <= POWER_W'(s2_square_re_q) + POWER_W'(s2_square_im_q);
    end
  end

  // STAGE 4: PRODUCTS JOINED
  logic s4_valid_q;
  logic [CTX_W-1:0] s4_ctx_q;
  logic s4_first_q;
  logic s4_last_q;
  logic [2:0] s4_count_q;
  logic [MAX_BITS_PER_SYM-1:0][PROD_W-1:0] s4_prod_q;
  logic [MAX_BITS_PER_SYM-1:0] s4_negative_q;
  logic [MAX_BITS_PER_SYM-1:0] s4_arg_zero_q;
  logic [PROD_W-1:0] s4_half_q;
  logic [PROD_W-1:0] s4_below_q;
  logic [SHIFT_W-2:0] s4_shift_q;
  logic s4_saturate_q;
  logic s4_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_ctx_q   <= s3_ctx_q;
      s4_first_q <= s3_first_q;
      s4_last_q  <= s3_last_q;
      s4_count_q <= s3_count_q;
      for (int i = 0; i < MAX_BITS_PER_SYM; i++) begin
        s4_prod_q[i] <= (PROD_W'(s3_prod_hi_q[i]) << ARG_LOW_W) + PROD_W'(s3_prod_lo_q[i]);
      end
      s4_negative_q <= s3_negative_q;
      s4_arg_zero_q <= s3_arg_zero_q;
      s4_half_q     <= s3_half_q;
      s4_below_q    <= s3_below_q;
      s4_shift_q    <= s3_shift_q;
      s4_saturate_q <= s3_saturate_q;
      s4_zero_q     <= s3_zero_q;
    end
  end

  // STAGE 5: ROUNDING, SATURATION AND SIGN
  // The product rounds up where its bit under the shift is set, and a
  // negative value only where some bit below that is set too, so both signs
  // round half up as the signed value would.
  function automatic logic [LLR_W-1:0] llr_of(
      logic [PROD_W-1:0] product, logic [PROD_W-1:0] half_step, logic [PROD_W-1:0] below,
      logic [SHIFT_W-2:0] shift, logic saturate, logic zero, logic sign_negative, logic arg_zero);
    logic [PROD_W-1:0] shifted;
    logic round_up;
    logic [LLR_W-1:0] magnitude;
    shifted  = product >> shift;
    round_up = (product & half_step) != '0 && (!sign_negative || (product & below) != '0);
    if (arg_zero || zero) begin
      magnitude = '0;
    end else if (saturate || shifted >= PROD_W'(LLR_POS) + PROD_W'(!round_up)) begin
      magnitude = LLR_POS;
    end else begin
      magnitude = shifted[LLR_W-1:0] + LLR_W'(round_up);
    end
    return sign_negative ? -magnitude : magnitude;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_out_valid <= 1'b0;
    end else begin
      demap_out_valid <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      demap_out_llr.ctx   <= s4_ctx_q;
      demap_out_llr.first <= s4_first_q;
      demap_out_llr.last  <= s4_last_q;
      demap_out_llr.count <= s4_count_q;
      for (int i = 0; i < MAX_BITS_PER_SYM; i++) begin
        demap_out_llr.llr[i] <= llr_of(
            s4_prod_q[i],
            s4_half_q,
            s4_below_q,
            s4_shift_q,
            s4_saturate_q,
            s4_zero_q,
            s4_negative_q[i],
            s4_arg_zero_q[i]
        );
      end
    end
  end

  // DECISION SUMS
  logic [LANE_CTX-1:0][POWER_SUM_W-1:0] power_sum_q;
  logic [LANE_CTX-1:0][WEIGHT_SUM_W-1:0] weight_sum_q;
  logic [LANE_CTX-1:0][REAL_SUM_W-1:0] real_sum_q;
  logic [LANE_CTX-1:0][IMAG_SUM_W-1:0] imag_sum_q;
  logic [POWER_SUM_W-1:0] s3_power_sum_q;
  logic [WEIGHT_SUM_W-1:0] s3_weight_sum_q;
  logic [REAL_SUM_W-1:0] s3_real_sum_q;
  logic [IMAG_SUM_W-1:0] s3_imag_sum_q;
  logic [POWER_SUM_W-1:0] power_sum_next;
  logic [WEIGHT_SUM_W-1:0] weight_sum_next;
  logic [REAL_SUM_W-1:0] real_sum_next;
  logic signed [IMAG_SUM_W-1:0] imag_sum_next;

  // The sums of the symbol's context are read a stage ahead of their update,
  // and taken from the update instead where the symbol ahead belongs to the
  // same context.
  logic sum_bypass;
  logic [LANE_CTX_W-1:0] s2_slot;

  assign s2_slot = s2_ctx_q[LANE_CTX_W-1:0];
  assign sum_bypass = s3_valid_q && s3_ctx_q[LANE_CTX_W-1:0] == s2_slot;

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_power_sum_q  <= sum_bypass ? power_sum_next : power_sum_q[s2_slot];
      s3_weight_sum_q <= sum_bypass ? weight_sum_next : weight_sum_q[s2_slot];
      s3_real_sum_q   <= sum_bypass ? real_sum_next : real_sum_q[s2_slot];
      s3_imag_sum_q   <= sum_bypass ? unsigned'(imag_sum_next) : imag_sum_q[s2_slot];
    end
  end

  assign power_sum_next  = s3_power_sum_q + POWER_SUM_W'(s3_power_q);
  assign weight_sum_next = s3_weight_sum_q + WEIGHT_SUM_W'(s3_weight_q);
  assign real_sum_next   = s3_real_sum_q + REAL_SUM_W'(s3_real_q);
  assign imag_sum_next   = signed'(s3_imag_sum_q) + IMAG_SUM_W'(s3_imag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_sum_q  <= '0;
      weight_sum_q <= '0;
      real_sum_q   <= '0;
      imag_sum_q   <= '0;
    end else begin
      for (int slot = 0; slot < LANE_CTX; slot++) begin
        if (arm_write && arm_ctx[LANE_CTX_W-1:0] == LANE_CTX_W'(unsigned'(slot))) begin
          power_sum_q[slot]  <= '0;
          weight_sum_q[slot] <= '0;
          real_sum_q[slot]   <= '0;
          imag_sum_q[slot]   <= '0;
        end else if (s3_valid_q && s3_slot_hot_q[slot]) begin
          power_sum_q[slot]  <= power_sum_next;
          weight_sum_q[slot] <= weight_sum_next;
          real_sum_q[slot]   <= real_sum_next;
          imag_sum_q[slot]   <= unsigned'(imag_sum_next);
        end
      end
    end
  end

  // ES/N0 AT THE LAST SYMBOL
  jh_demap_esn0 #(
      .POWER_SUM_W (POWER_SUM_W),
      .WEIGHT_SUM_W(WEIGHT_SUM_W),
      .REAL_SUM_W  (REAL_SUM_W),
      .IMAG_SUM_W  (IMAG_SUM_W)
  ) u_esn0 (
      .clk               (clk),
      .rst_n             (rst_n),
      .end_valid         (s3_valid_q && s3_last_q),
      .end_ctx           (s3_ctx_q),
      .end_power_sum     (power_sum_next),
      .end_weight_sum    (weight_sum_next),
      .end_real_sum      (real_sum_next),
      .end_imag_sum      (imag_sum_next),
      .demap_report_valid(demap_report_valid),
      .demap_report_end  (demap_report_end)
  );

endmodule
