// Per-context power tracker that attaches the block-floating exponent to each output.
module jh_select_tracker
  import jh_pkg::*;
  import jh_select_pkg::*;
#(
    parameter int PIPE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic         rrc_tracker_valid,
    input out_tag_t     rrc_tracker_tag,
    input jh_sel_cplx_t rrc_tracker_sample,

    output logic           tracker_all_valid,
    output jh_sel_sample_t tracker_all_sample
);

  localparam int SQUARE_W = 2 * SEL_W;
  localparam int POWER_W = SQUARE_W;
  localparam int LEAK_SHIFT = 3;
  localparam int EXP_TARGET = 13;  // puts the RMS between 22 and 45 after the shift
  localparam int EXP_MAX = 8;

  typedef logic [POWER_W-1:0] power_t;

  function automatic logic [SEL_EXP_W-1:0] exponent_of(power_t power);
    int length;
    int exponent;
    length = 0;
    for (int i = 0; i < POWER_W; i++) begin
      if (power[i]) begin
        length = i + 1;
      end
    end
    exponent = EXP_TARGET - length / 2;
    if (exponent > EXP_MAX) begin
      exponent = EXP_MAX;
    end else if (exponent < 0) begin
      exponent = 0;
    end
    return SEL_EXP_W'($unsigned(exponent));
  endfunction

  // SQUARES
  logic valid_c8;
  out_tag_t tag_c8;
  jh_sel_cplx_t sample_c8;
  logic [SQUARE_W-1:0] square_re_c8;
  logic [SQUARE_W-1:0] square_im_c8;

  always_ff @(posedge clk) begin
    if (rrc_tracker_valid) begin
      tag_c8 <= rrc_tracker_tag;
      sample_c8 <= rrc_tracker_sample;
      square_re_c8 <= $unsigned(
          SQUARE_W'(rrc_tracker_sample.re) * SQUARE_W'(rrc_tracker_sample.re)
      );
      square_im_c8 <= $unsigned(
          SQUARE_W'(rrc_tracker_sample.im) * SQUARE_W'(rrc_tracker_sample.im)
      );
    end
  end

  // MAGNITUDE
  logic valid_c9;
  out_tag_t tag_c9;
  jh_sel_cplx_t sample_c9;
  power_t magnitude_c9;

  always_ff @(posedge clk) begin
    if (valid_c8) begin
      tag_c9       <= tag_c8;
      sample_c9    <= sample_c8;
      magnitude_c9 <= square_re_c8 + square_im_c8;
    end
  end

  // TRACKER UPDATE
  // The first output of a context loads the tracker, later ones leak towards the new power. The
  // leak p + floor((m - p) / 8) is formed as floor((7 p + m) / 8), one sum of three terms. The
  // entry is read a cycle ahead. That is safe because outputs of one slot come at most once per
  // 8-cycle frame, so no write to the entry falls between the read and its use.
  localparam int LEAK_SUM_W = POWER_W + LEAK_SHIFT;
  power_t [SLOTS_PER_PIPE-1:0] power_q;
  power_t power_old_c9;
  power_t power_new;
  logic [LEAK_SUM_W-1:0] leak_sum;

  always_ff @(posedge clk) begin
    if (valid_c8) begin
      power_old_c9 <= power_q[tag_c8.slot];
    end
  end
  assign leak_sum = (LEAK_SUM_W'(power_old_c9) << LEAK_SHIFT) - LEAK_SUM_W'(power_old_c9)
      + LEAK_SUM_W'(magnitude_c9);
  assign power_new = (tag_c9.index == '0) ? magnitude_c9 : POWER_W'(leak_sum >> LEAK_SHIFT);

  always_ff @(posedge clk) begin
    if (valid_c9) begin
      power_q[tag_c9.slot] <= power_new;
    end
  end

  logic valid_c10;
  out_tag_t tag_c10;
  jh_sel_cplx_t sample_c10;
  power_t power_c10;

  always_ff @(posedge clk) begin
    if (valid_c9) begin
      tag_c10    <= tag_c9;
      sample_c10 <= sample_c9;
      power_c10  <= power_new;
    end
  end

  // OUTPUT
  logic valid_c11;

  always_ff @(posedge clk) begin
    if (valid_c10) begin
      tracker_all_sample.ctx      <= {PIPE_W'(PIPE), tag_c10.slot};
      tracker_all_sample.index    <= tag_c10.index;
      tracker_all_sample.last     <= tag_c10.last;
      tracker_all_sample.exponent <= exponent_of(power_c10);
      tracker_all_sample.data     <= sample_c10;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c8  <= 1'b0;
      valid_c9  <= 1'b0;
      valid_c10 <= 1'b0;
      valid_c11 <= 1'b0;
    end else begin
      valid_c8  <= rrc_tracker_valid;
      valid_c9  <= valid_c8;
      valid_c10 <= valid_c9;
      valid_c11 <= valid_c10;
    end
  end

  assign tracker_all_valid = valid_c11;

endmodule
