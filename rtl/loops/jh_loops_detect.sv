// Gardner, decision-directed carrier and gain, and quadricorrelator detectors of one loop engine.
module jh_loops_detect
  import jh_pkg::*;
  import jh_loops_pkg::*;
(
    input logic clk,

    input logic              issue_valid,
    input logic [SLOT_W-1:0] issue_slot,
    input logic              load_valid,
    input logic [SLOT_W-1:0] load_slot,

    // each part of the engine reads the stages it works in
    // verilator lint_off UNUSEDSIGNAL
    input logic        [ENGINE_STAGES-1:0] valid_q,
    input engine_tag_t [ENGINE_STAGES-1:0] tag_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic                            quad_enable,

    input engine_y_t                  sample,     // stage 2
    input engine_y_t                  sample_s3,
    input engine_s_t                  norm_next,  // stage 6, before its register
    input logic signed [UF_EXP_W-1:0] gexp_s5,

    output engine_error_t error_s7
);
  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int Y_W = ENGINE_Y_W;
  localparam int S_W = ENGINE_S_W;
  localparam int EN_W = ENGINE_EN_W;
  localparam int ERR_W = ENGINE_ERR_W;

  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [ERR_W-1:0] err_t;

  // CONTEXT STATE
  err_t [SLOTS-1:0] eprev_q;  // Costas output of the previous symbol
  logic [SLOTS-1:0][2*Y_W-1:0] yprev_q;  // on-time sample of the previous symbol
  logic [SLOTS-1:0][2*Y_W-1:0] ymid_q;  // sample between the previous symbol and this one

  // STAGE 0: STATE SNAPSHOT
  logic signed [ERR_W-1:0] eprev_s0;
  logic [2*Y_W-1:0] yprev_s0;
  logic [2*Y_W-1:0] ymid_s0;

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      eprev_s0 <= eprev_q[issue_slot];
      yprev_s0 <= yprev_q[issue_slot];
      ymid_s0  <= ymid_q[issue_slot];
    end
  end

  logic signed [ERR_W-1:0] eprev_d[7:1];
  logic [2*Y_W-1:0] ymid_d[4:1];
  logic [2*Y_W-1:0] yprev_d[3:1];

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      eprev_d[1] <= eprev_s0;
      ymid_d[1]  <= ymid_s0;
      yprev_d[1] <= yprev_s0;
    end
    for (int unsigned i = 2; i <= 7; i++) begin
      if (valid_q[i-1]) eprev_d[i] <= eprev_d[i-1];
    end
    for (int unsigned i = 2; i <= 4; i++) begin
      if (valid_q[i-1]) ymid_d[i] <= ymid_d[i-1];
    end
    for (int unsigned i = 2; i <= 3; i++) begin
      if (valid_q[i-1]) yprev_d[i] <= yprev_d[i-1];
    end
  end

  // STAGE 4: GARDNER DIFFERENCE
  logic signed [Y_W:0] diff_re_s4;
  logic signed [Y_W:0] diff_im_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      diff_re_s4 <= (Y_W + 1)'(y_t'(yprev_d[3][Y_W-1:0])) - (Y_W + 1)'(sample_s3.re);
      diff_im_s4 <= (Y_W + 1)'(y_t'(yprev_d[3][2*Y_W-1:Y_W])) - (Y_W + 1)'(sample_s3.im);
    end
  end

  // STAGE 5: GARDNER PRODUCTS IN CARRY-SAVE FORM
  // Both products diff mid are written as rows of AND gates, one per bit of mid, and reduced
  // to one carry-save pair at the width of the sum, so stage 5 holds no carry chain. The sign
  // bit of mid weighs minus 2^18, so its row is inverted. No row is sign-extended: the top bit
  // of each row is inverted in place, and one constant row takes back what those bits and the
  // inverted rows add for both rails. The pair sums to the exact value, which the width holds.
  localparam int GARD_W = 2 * Y_W + 3;
  localparam int RAILS = 2;  // in-phase, quadrature
  localparam int GROUP_ROWS = 5;  // rows of mid reduced in a chain
  localparam int GROUPS = 4;  // groups of each rail

  typedef logic signed [GARD_W-1:0] gard_t;

  localparam gard_t GARD_CONSTANT = 41'sh180_0018_0000;

  typedef struct packed {
    gard_t sum;
    gard_t carry;
  } gard_pair_t;

  function automatic gard_pair_t gard_add(gard_pair_t p, gard_t row);
    gard_pair_t next;
    next.sum   = p.sum ^ p.carry ^ row;
    next.carry = ((p.sum & p.carry) | (p.sum & row) | (p.carry & row)) <<< 1;
    return next;
  endfunction

  function automatic gard_pair_t gard_merge(gard_pair_t a, gard_pair_t b);
    return gard_add(gard_add(a, b.sum), b.carry);
  endfunction

  function automatic gard_t gard_row(logic [Y_W:0] diff, logic [Y_W-1:0] mid, int bit_index);
    logic [Y_W:0] part;
    part = mid[bit_index] ? diff : '0;
    if (bit_index == Y_W - 1) return gard_t'({part[Y_W], ~part[Y_W-1:0]}) << bit_index;
    return gard_t'({~part[Y_W], part[Y_W-1:0]}) << bit_index;
  endfunction

  logic [RAILS-1:0][Y_W:0] diff_s4;
  logic [RAILS-1:0][Y_W-1:0] mid_s4;
  gard_t gard_rows[RAILS][Y_W];
  gard_pair_t gard_groups[RAILS*GROUPS];
  gard_pair_t gard_halves[RAILS*GROUPS/2];
  gard_pair_t gard_pair_s5;

  assign diff_s4   = {diff_im_s4, diff_re_s4};
  assign mid_s4[0] = ymid_d[4][Y_W-1:0];
  assign mid_s4[1] = ymid_d[4][2*Y_W-1:Y_W];

  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      for (int j = 0; j < Y_W; j++) gard_rows[r][j] = gard_row(diff_s4[r], mid_s4[r], j);
    end

    for (int r = 0; r < RAILS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        gard_groups[r*GROUPS+g].sum   = gard_rows[r][g*GROUP_ROWS];
        gard_groups[r*GROUPS+g].carry = gard_rows[r][g*GROUP_ROWS+1];
        for (int j = g * GROUP_ROWS + 2; j < (g + 1) * GROUP_ROWS && j < Y_W; j++) begin
          gard_groups[r*GROUPS+g] = gard_add(gard_groups[r*GROUPS+g], gard_rows[r][j]);
        end
      end
    end
    gard_groups[RAILS*GROUPS-1] = gard_add(gard_groups[RAILS*GROUPS-1], GARD_CONSTANT);

    for (int h = 0; h < RAILS * GROUPS / 2; h++) begin
      gard_halves[h] = gard_merge(gard_groups[2*h], gard_groups[2*h+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      gard_pair_s5 <= gard_merge(gard_merge(gard_halves[0], gard_halves[1]),
                                 gard_merge(gard_halves[2], gard_halves[3]));
    end
  end

  // STAGE 6: GARDNER SUM
  logic signed [GARD_W-1:0] gard_sum_s6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) gard_sum_s6 <= gard_pair_s5.sum + gard_pair_s5.carry;
  end

  // The Gardner shift, 2 exponent - 4, is split into its direction and a magnitude for each
  // shifter a stage early, for the same reason as the normalization shift.
  logic signed [6:0] gard_shift;
  logic gard_right_s6;
  (* keep *) logic [6:0] gard_right_shift_s6;
  (* keep *) logic [6:0] gard_left_shift_s6;

  assign gard_shift = 7'(gexp_s5) * 7'sd2 - 7'sd4;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      gard_right_s6 <= gard_shift < 0;
      gard_right_shift_s6 <= unsigned'(-gard_shift);
      gard_left_shift_s6 <= unsigned'(gard_shift);
    end
  end

  // STAGE 6: SLICER
  // The normalized symbol y = u + j v has unit mean energy at 4,096. The slicer names the
  // nearest point a of the burst's modulation by the magnitudes of the components of sqrt(2) a,
  // in units of 1/1024, and the signs of u and v give their signs. A zero component counts
  // as positive. The slicer and the constant multiples work on the normalized sample as it
  // enters its register, so stage 7 only adds and saturates.
  localparam int POINT_FRAC = 10;
  localparam int POINT_W = 11;  // 1,374 at most
  localparam logic signed [S_W-1:0] QAM_EDGE = 18'sd2590;  // 2/sqrt(10), outer above it
  // sqrt(2) |a|^2 with three fraction bits
  localparam logic signed [ERR_W-1:0] TARGET_UNIT = 18'sd5793;
  localparam logic signed [ERR_W-1:0] TARGET_16QAM_INNER = 18'sd1159;
  localparam logic signed [ERR_W-1:0] TARGET_16QAM_OUTER = 18'sd10427;

  typedef enum logic [2:0] {
    POINT_IS_QPSK,   // 1
    POINT_IS_MAJOR,  // sqrt(2) cos(pi/8)
    POINT_IS_MINOR,  // sqrt(2) sin(pi/8)
    POINT_IS_INNER,  // sqrt(2/10)
    POINT_IS_OUTER   // 3 sqrt(2/10)
  } point_e;

  typedef struct packed {
    point_e re;
    point_e im;
  } decision_t;

  // Magnitudes are taken in ones' complement, so a negative component counts one step of
  // 1/4,096 smaller, and compared as a tree of greater and equal pairs. Both keep carry chains
  // out of the stage, which follows the normalization's shift.
  localparam int MAG_W = S_W - 1;
  localparam int TREE_W = 32;

  function automatic logic greater(logic [MAG_W-1:0] a, logic [MAG_W-1:0] b);
    logic [TREE_W-1:0] above;
    logic [TREE_W-1:0] equal;
    above = '0;
    equal = '1;
    for (int i = 0; i < MAG_W; i++) begin
      above[i] = a[i] & ~b[i];
      equal[i] = ~(a[i] ^ b[i]);
    end
    for (int span = 1; span < TREE_W; span = 2 * span) begin
      for (int i = 0; i + span < TREE_W; i = i + 2 * span) begin
        above[i] = above[i+span] | (equal[i+span] & above[i]);
        equal[i] = equal[i+span] & equal[i];
      end
    end
    return above[0];
  endfunction

  logic signed [S_W-1:0] s_re_next;
  logic signed [S_W-1:0] s_im_next;
  logic [MAG_W-1:0] mag_re;
  logic [MAG_W-1:0] mag_im;
  logic steep;  // |v| > |u|
  logic outer_re;
  logic outer_im;
  decision_t decision;
  logic signed [ERR_W-1:0] target;

  assign s_re_next = norm_next.re;
  assign s_im_next = norm_next.im;
  assign mag_re = s_re_next[MAG_W-1:0] ^ {MAG_W{s_re_next[S_W-1]}};
  assign mag_im = s_im_next[MAG_W-1:0] ^ {MAG_W{s_im_next[S_W-1]}};
  assign steep = greater(mag_im, mag_re);

  assign outer_re = s_re_next > QAM_EDGE || s_re_next < -QAM_EDGE;
  assign outer_im = s_im_next > QAM_EDGE || s_im_next < -QAM_EDGE;

  always_comb begin
    if (tag_q[5].modulation == MOD_8PSK) begin
      decision.re = steep ? POINT_IS_MINOR : POINT_IS_MAJOR;
      decision.im = steep ? POINT_IS_MAJOR : POINT_IS_MINOR;
      target = TARGET_UNIT;
    end else if (tag_q[5].modulation == MOD_16QAM) begin
      decision.re = outer_re ? POINT_IS_OUTER : POINT_IS_INNER;
      decision.im = outer_im ? POINT_IS_OUTER : POINT_IS_INNER;
      target = (outer_re && outer_im) ? TARGET_16QAM_OUTER :
          (outer_re || outer_im) ? TARGET_UNIT : TARGET_16QAM_INNER;
    end else begin
      decision.re = POINT_IS_QPSK;
      decision.im = POINT_IS_QPSK;
      target = TARGET_UNIT;
    end
  end

  // STAGE 6: CARRY-SAVE MULTIPLES
  // With A = sqrt(2) a, the carrier error sqrt(2) Im(y a*) is v A_re - u A_im and the gain error
  // sqrt(2) (|a|^2 - Re(y a*)) is the target less u A_re + v A_im. A component of A takes the
  // sign of its own rail. Each product of a component by a constant of the table is a sum of
  // signed powers of two, kept in carry-save form, so stage 6 carries no carry chain behind the
  // normalization. Every multiple is registered, and stage 7 selects by the registered decision,
  // because the decision drives several hundred selects and its fan-out would otherwise follow
  // the slicer's compares in the same stage. Each vector drops its ten fraction bits as it is
  // registered, which is exact for the QPSK multiple. A constant per sum takes in the gain
  // target, two for every inverted QPSK pair and one for every other pair, the mean of what its
  // two vectors drop.
  localparam int PROD_W = S_W + POINT_W;
  localparam int SUM_W = PROD_W + 2;
  // The vectors of a pair may each pass the signed range that their sum keeps, so the scaled sum
  // is taken modulo 2^21, which holds every error.
  localparam int ERROR_W = SUM_W - POINT_FRAC;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ERROR_W-1:0] error_t;

  typedef struct packed {
    sum_t sum;
    sum_t carry;
  } pair_t;

  typedef struct packed {
    error_t sum;
    error_t carry;
  } scaled_pair_t;

  function automatic pair_t compress(sum_t a, sum_t b, sum_t c);
    pair_t p;
    p.sum   = a ^ b ^ c;
    p.carry = ((a & b) | (a & c) | (b & c)) <<< 1;
    return p;
  endfunction

  function automatic scaled_pair_t scaled(pair_t p);
    return '{sum: error_t'(p.sum >>> POINT_FRAC), carry: error_t'(p.carry >>> POINT_FRAC)};
  endfunction

  // A pair sums to its multiple less the count of its negative terms, each taken as the
  // inverted term, before its vectors are truncated.
  typedef struct packed {
    scaled_pair_t major;  // 1,338 = 1,024 + 256 + 64 - 8 + 2
    scaled_pair_t minor;  // 554 = 512 + 32 + 8 + 2
    scaled_pair_t inner;  // 458 = 512 - 64 + 8 + 2
    scaled_pair_t outer;  // 1,374 = 1,024 + 256 + 64 + 32 - 2
    error_t unit;  // the QPSK multiple, with no carry vector
  } multiples_t;

  function automatic multiples_t multiples_of(sum_t x);
    multiples_t m;
    pair_t p;
    p = compress(x <<< 10, x <<< 8, x <<< 6);
    p = compress(p.sum, p.carry, ~(x <<< 3));
    m.major = scaled(compress(p.sum, p.carry, x <<< 1));
    p = compress(x <<< 9, x <<< 5, x <<< 3);
    m.minor = scaled(compress(p.sum, p.carry, x <<< 1));
    p = compress(x <<< 9, ~(x <<< 6), x <<< 3);
    m.inner = scaled(compress(p.sum, p.carry, x <<< 1));
    p = compress(x <<< 10, x <<< 8, x <<< 6);
    p = compress(p.sum, p.carry, x <<< 5);
    m.outer = scaled(compress(p.sum, p.carry, ~(x <<< 1)));
    m.unit = error_t'(x);
    return m;
  endfunction

  function automatic scaled_pair_t pick(multiples_t m, point_e point);
    case (point)
      POINT_IS_MAJOR: return m.major;
      POINT_IS_MINOR: return m.minor;
      POINT_IS_INNER: return m.inner;
      POINT_IS_OUTER: return m.outer;
      POINT_IS_QPSK: return '{sum: m.unit, carry: '0};
      default: return '{sum: m.unit, carry: '0};
    endcase
  endfunction

  // the pair of a product, inverted where the sum takes its negative, and the constant it owes
  function automatic scaled_pair_t operand(scaled_pair_t p, logic invert);
    return invert ? '{sum: ~p.sum, carry: ~p.carry} : p;
  endfunction

  function automatic error_t owed(point_e point, logic invert);
    if (point == POINT_IS_QPSK) return invert ? error_t'(2) : error_t'(0);
    return error_t'(1);
  endfunction

  // The multiples, the decision and the inversions are kept as written, one copy of the last
  // two for each sum. Synthesis would otherwise merge the equal sign bits of the multiples and
  // the copies into registers of 50 and more loads ahead of the selects.
  logic negative_re;
  logic negative_im;
  (* keep *) multiples_t re_multiples_s6;
  (* keep *) multiples_t im_multiples_s6;
  (* keep *) decision_t carrier_decision_s6;
  (* keep *) decision_t gain_decision_s6;
  (* keep *) logic [1:0] carrier_invert_s6;
  (* keep *) logic [1:0] gain_invert_s6;
  error_t carrier_constant_s6;
  error_t gain_constant_s6;

  assign negative_re = s_re_next[S_W-1];
  assign negative_im = s_im_next[S_W-1];

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      re_multiples_s6 <= multiples_of(sum_t'(s_re_next));
      im_multiples_s6 <= multiples_of(sum_t'(s_im_next));
      carrier_decision_s6 <= decision;
      gain_decision_s6 <= decision;
      carrier_invert_s6 <= {!negative_im, negative_re};
      gain_invert_s6 <= {!negative_im, !negative_re};
      carrier_constant_s6 <= owed(decision.re, negative_re) + owed(decision.im, !negative_im);
      gain_constant_s6 <= error_t'(target) + owed(
          decision.re, !negative_re
      ) + owed(
          decision.im, !negative_im
      );
    end
  end

  // STAGE 7: CARRIER, GAIN AND GARDNER NORMALIZATION
  function automatic logic signed [EN_W-1:0] shift_saturate(logic signed [2*Y_W+2:0] value,
                                                            logic right, logic [6:0] right_amount,
                                                            logic [6:0] left_amount);
    logic signed [2*Y_W+2+40:0] wide;
    if (right) wide = (2 * Y_W + 43)'(value) >>> right_amount;
    else wide = (2 * Y_W + 43)'(value) <<< left_amount;
    if (wide > (2 * Y_W + 43)'((1 << (EN_W - 1)) - 1)) return EN_W'((1 << (EN_W - 1)) - 1);
    if (wide < -(2 * Y_W + 43)'((1 << (EN_W - 1)) - 1)) return -EN_W'((1 << (EN_W - 1)) - 1);
    return EN_W'(wide);
  endfunction

  error_t carrier;
  error_t gain;
  logic signed [EN_W-1:0] gard_norm;

  scaled_pair_t [1:0] carrier_pairs;
  scaled_pair_t [1:0] gain_pairs;

  // v |A_re| and u |A_im| for the carrier, u |A_re| and v |A_im| for the gain
  always_comb begin
    carrier_pairs[0] = operand(pick(im_multiples_s6, carrier_decision_s6.re), carrier_invert_s6[0]);
    carrier_pairs[1] = operand(pick(re_multiples_s6, carrier_decision_s6.im), carrier_invert_s6[1]);
    gain_pairs[0] = operand(pick(re_multiples_s6, gain_decision_s6.re), gain_invert_s6[0]);
    gain_pairs[1] = operand(pick(im_multiples_s6, gain_decision_s6.im), gain_invert_s6[1]);
    carrier = carrier_pairs[0].sum + carrier_pairs[0].carry + carrier_pairs[1].sum +
        carrier_pairs[1].carry + carrier_constant_s6;
    gain = gain_pairs[0].sum + gain_pairs[0].carry + gain_pairs[1].sum + gain_pairs[1].carry +
        gain_constant_s6;
  end

  assign gard_norm = shift_saturate(
      gard_sum_s6, gard_right_s6, gard_right_shift_s6, gard_left_shift_s6
  );

  logic signed [ERR_W-1:0] costas_s7;
  logic signed [ERR_W-1:0] amp_err_s7;
  logic signed [ EN_W-1:0] gard_s7;

  localparam logic signed [ERROR_W-1:0] CARRIER_MAX = ERROR_W'(16383);
  localparam logic signed [ERROR_W-1:0] GAIN_MAX = ERROR_W'((1 << (ERR_W - 1)) - 1);

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      // error in phase units is about twice the detector output at this scale
      costas_s7 <= (carrier > CARRIER_MAX) ? ERR_W'(32767) :
          (carrier < -CARRIER_MAX) ? -ERR_W'(32767) : ERR_W'(carrier <<< 1);
      amp_err_s7 <= (gain > GAIN_MAX) ? ERR_W'(GAIN_MAX) :
          (gain < -GAIN_MAX) ? -ERR_W'(GAIN_MAX) : ERR_W'(gain);
      gard_s7 <= gard_norm;
    end
  end

  // QUADRICORRELATOR
  logic quad_on;
  logic quad_close;
  err_t quad_error;

  assign quad_on = quad_enable && tag_q[7].stage == 2'd0;
  assign quad_close = quad_enable && tag_q[7].quad_close;

  // The quadricorrelator terms telescope, so when stage 0 ends the integrator would keep the
  // gain times the last Costas output alone, one symbol's noise. The first symbol after stage 0
  // takes that residue back out.
  always_comb begin
    if (quad_on) quad_error = err_t'(costas_s7 - eprev_d[7]);
    else if (quad_close) quad_error = -eprev_d[7];
    else quad_error = '0;
  end

  assign error_s7.costas = costas_s7;
  assign error_s7.quad = quad_error;
  assign error_s7.amplitude = amp_err_s7;
  assign error_s7.gardner = gard_s7;

  // STATE WRITES
  logic signed [ERR_W-1:0] costas_s8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) costas_s8 <= costas_s7;
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (load_valid && load_slot == SLOT_W'(s)) begin
        eprev_q[s] <= '0;
        yprev_q[s] <= '0;
        ymid_q[s]  <= '0;
      end else begin
        if (valid_q[2] && tag_q[2].slot == SLOT_W'(s)) begin
          if (tag_q[2].strobe) yprev_q[s] <= sample;
          else ymid_q[s] <= sample;
        end
        if (valid_q[8] && tag_q[8].slot == SLOT_W'(s) && tag_q[8].update && !tag_q[8].pad) begin
          eprev_q[s] <= costas_s8;
        end
      end
    end
  end

endmodule
