// One lane of polyphase branch filters, collecting the eight branch sums of a frame.
module jh_chan_branch
  import jh_pkg::*;
#(
    parameter int TAPS = 16,
    parameter int COEF_W = 18,
    parameter int PRODUCT_W = 36,
    parameter int ACC_W = 40,
    parameter int SHIFT = 16,
    parameter int BRANCH_W = 20
) (
    input logic clk,
    input logic rst_n,

    input logic                                  select_valid,
    input logic                                  select_last,
    input logic           [     2:0]             select_time,
    input jh_front_cplx_t [TAPS-1:0]             select_taps,
    input logic           [TAPS-1:0][COEF_W-1:0] select_coefs_re,
    input logic           [TAPS-1:0][COEF_W-1:0] select_coefs_im,

    output logic [BIN_FRAME_CYCLES-1:0][1:0][BRANCH_W-1:0] branch_fft_sums,
    output logic                                           branch_fft_done
);

  localparam int GROUPS = TAPS / 4;
  localparam int GROUP_W = PRODUCT_W + 2;

  typedef struct packed {
    logic valid;
    logic last;
    logic [2:0] time_index;
  } branch_ctrl_t;

  // CONTROL PIPELINE
  branch_ctrl_t product_ctrl_q;
  branch_ctrl_t group_ctrl_q;
  branch_ctrl_t acc_ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_ctrl_q <= '0;
      group_ctrl_q <= '0;
      acc_ctrl_q <= '0;
      branch_fft_done <= 1'b0;
    end else begin
      product_ctrl_q <= '{valid: select_valid, last: select_last, time_index: select_time};
      group_ctrl_q <= product_ctrl_q;
      acc_ctrl_q <= group_ctrl_q;
      branch_fft_done <= acc_ctrl_q.valid && acc_ctrl_q.last;
    end
  end

  // PRODUCTS
  logic signed [PRODUCT_W-1:0] product_re_q[TAPS];
  logic signed [PRODUCT_W-1:0] product_im_q[TAPS];

  always_ff @(posedge clk) begin
    if (select_valid) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        product_re_q[tap] <= PRODUCT_W'(select_taps[tap].re * $signed(select_coefs_re[tap]));
        product_im_q[tap] <= PRODUCT_W'(select_taps[tap].im * $signed(select_coefs_im[tap]));
      end
    end
  end

  // ADDER TREE, TWO LEVELS PER STAGE
  logic signed [GROUP_W-1:0] group_re_q[GROUPS];
  logic signed [GROUP_W-1:0] group_im_q[GROUPS];
  logic signed [  ACC_W-1:0] acc_re_q;
  logic signed [  ACC_W-1:0] acc_im_q;

  always_ff @(posedge clk) begin
    if (product_ctrl_q.valid) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_re_q[group] <= GROUP_W'(product_re_q[4*group]) + GROUP_W'(product_re_q[4*group+1])
            + GROUP_W'(product_re_q[4*group+2]) + GROUP_W'(product_re_q[4*group+3]);
        group_im_q[group] <= GROUP_W'(product_im_q[4*group]) + GROUP_W'(product_im_q[4*group+1])
            + GROUP_W'(product_im_q[4*group+2]) + GROUP_W'(product_im_q[4*group+3]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_ctrl_q.valid) begin
      acc_re_q <= ACC_W'(group_re_q[0]) + ACC_W'(group_re_q[1]) + ACC_W'(group_re_q[2])
          + ACC_W'(group_re_q[3]);
      acc_im_q <= ACC_W'(group_im_q[0]) + ACC_W'(group_im_q[1]) + ACC_W'(group_im_q[2])
          + ACC_W'(group_im_q[3]);
    end
  end

  // ROUND AND COLLECT
  // The prototype bounds every branch sum well inside BRANCH_W, so the top bits are dropped
  // without saturation.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ACC_W-1:0] round_re;
  logic signed [ACC_W-1:0] round_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign round_re = (acc_re_q + (ACC_W'(1) <<< (SHIFT - 1))) >>> SHIFT;
  assign round_im = (acc_im_q + (ACC_W'(1) <<< (SHIFT - 1))) >>> SHIFT;

  always_ff @(posedge clk) begin
    if (acc_ctrl_q.valid) begin
      branch_fft_sums[acc_ctrl_q.time_index][0] <= $unsigned(BRANCH_W'(round_re));
      branch_fft_sums[acc_ctrl_q.time_index][1] <= $unsigned(BRANCH_W'(round_im));
    end
  end

endmodule
