// Gardner, Costas, quadricorrelator and amplitude detectors of one loop engine.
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
    input engine_s_t                  norm_s6,
    input logic signed [UF_EXP_W-1:0] gexp_s5,

    output engine_error_t error_s7
);
  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int Y_W = ENGINE_Y_W;
  localparam int S_W = ENGINE_S_W;
  localparam int EN_W = ENGINE_EN_W;
  localparam int ERR_W = ENGINE_ERR_W;
  localparam logic signed [ERR_W-1:0] AMP_TARGET = 5793;  // SYM_ONE sqrt(2) with three fraction bits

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

  // STAGE 5: GARDNER PARTIAL PRODUCTS
  localparam int MID_LOW = 9;
  localparam int GARD_PART_W = 2 * Y_W - MID_LOW + 2;

  typedef logic signed [GARD_PART_W-1:0] gard_part_t;

  gard_part_t gard_re_high_s5;
  gard_part_t gard_re_low_s5;
  gard_part_t gard_im_high_s5;
  gard_part_t gard_im_low_s5;
  y_t mid_re;
  y_t mid_im;

  assign mid_re = y_t'(ymid_d[4][Y_W-1:0]);
  assign mid_im = y_t'(ymid_d[4][2*Y_W-1:Y_W]);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      gard_re_high_s5 <= gard_part_t'(diff_re_s4) * gard_part_t'(signed'(mid_re[Y_W-1:MID_LOW]));
      gard_re_low_s5 <= gard_part_t'(diff_re_s4) * gard_part_t'(signed'({1'b0, mid_re[MID_LOW-1:0]}));
      gard_im_high_s5 <= gard_part_t'(diff_im_s4) * gard_part_t'(signed'(mid_im[Y_W-1:MID_LOW]));
      gard_im_low_s5 <= gard_part_t'(diff_im_s4) * gard_part_t'(signed'({1'b0, mid_im[MID_LOW-1:0]}));
    end
  end

  // STAGE 6: GARDNER SUM
  logic signed [2*Y_W+2:0] gard_sum_s6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      gard_sum_s6 <= (((2 * Y_W + 3)'(gard_re_high_s5) + (2 * Y_W + 3)'(gard_im_high_s5)) <<< MID_LOW) +
          ((2 * Y_W + 3)'(gard_re_low_s5) + (2 * Y_W + 3)'(gard_im_low_s5));
    end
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

  // STAGE 7: COSTAS, AMPLITUDE, GARDNER NORMALIZATION
  logic signed [S_W-1:0] s_re_s6;
  logic signed [S_W-1:0] s_im_s6;
  logic signed [S_W:0] costas;
  logic [S_W:0] amp_sum;
  logic signed [EN_W-1:0] gard_norm;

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

  assign s_re_s6 = norm_s6.re;
  assign s_im_s6 = norm_s6.im;
  assign costas = (s_re_s6[S_W-1] ? -(S_W + 1)'(s_im_s6) : (S_W + 1)'(s_im_s6)) -
      (s_im_s6[S_W-1] ? -(S_W + 1)'(s_re_s6) : (S_W + 1)'(s_re_s6));
  assign amp_sum = (S_W + 1)'(unsigned'(s_re_s6[S_W-1] ? -s_re_s6 : s_re_s6)) +
      (S_W + 1)'(unsigned'(s_im_s6[S_W-1] ? -s_im_s6 : s_im_s6));
  assign gard_norm = shift_saturate(
      gard_sum_s6, gard_right_s6, gard_right_shift_s6, gard_left_shift_s6
  );

  logic signed [ERR_W-1:0] costas_s7;
  logic signed [ERR_W-1:0] amp_err_s7;
  logic signed [ EN_W-1:0] gard_s7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      // error in phase units is about twice the detector output at this scale
      costas_s7 <= (costas > (S_W + 1)'(16383)) ? ERR_W'(32767) :
          (costas < -(S_W + 1)'(16383)) ? -ERR_W'(32767) : ERR_W'(costas <<< 1);
      amp_err_s7 <= AMP_TARGET - err_t'(signed'({1'b0, amp_sum}));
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
