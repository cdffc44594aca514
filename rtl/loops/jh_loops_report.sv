// End-of-burst frequency error in tick-rate NCO units.
module jh_loops_report
  import jh_pkg::*;
#(
    parameter logic [PIPE_W-1:0] PIPE = '0
) (
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input logic [SLOT_W-1:0] in_slot,
    input logic [      31:0] in_freq,   // cycles per sample times 2^32
    input logic [RATE_W-1:0] in_rate,

    output logic         loops_report_valid,
    output jh_loop_end_t loops_report_end
);

  // 6 / (125 D) with D = 8 / 2^rate, taken as 6 / 1000 x 2^rate. The scale 25,769,804 (6 / 1000
  // x 2^32) is applied as two 13-bit halves, and the frequency as two 16-bit halves, to keep each
  // product short. The four products are joined over the next two stages.
  localparam logic [12:0] SCALE_HIGH = 13'd3145;
  localparam logic [12:0] SCALE_LOW = 13'd5964;
  localparam int HALF_W = FREQ_W / 2;
  localparam int QUARTER_W = HALF_W + 14;
  localparam int PART_W = FREQ_W + 14;
  localparam int PRODUCT_W = 64;

  typedef logic signed [QUARTER_W-1:0] quarter_t;

  logic [31:0] freq_q;
  quarter_t [1:0][1:0] quarter_q;  // frequency half, scale half
  logic signed [PART_W-1:0] part_high_q;
  logic signed [PART_W-1:0] part_low_q;
  logic signed [PRODUCT_W-1:0] product;
  logic [2:0][RATE_W-1:0] rate_q;
  logic [2:0][SLOT_W-1:0] slot_q;
  logic [2:0] valid_q;

  // The input is registered ahead of the products, because the frequency comes from the loop
  // filter's adder in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      loops_report_valid <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
      loops_report_valid <= valid_q[2];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      freq_q <= in_freq;
      rate_q[0] <= in_rate;
      slot_q[0] <= in_slot;
    end
    if (valid_q[0]) begin
      quarter_q[1][1] <= quarter_t'(signed'(freq_q[FREQ_W-1:HALF_W])) * quarter_t'(signed'({1'b0, SCALE_HIGH}));
      quarter_q[1][0] <= quarter_t'(signed'(freq_q[FREQ_W-1:HALF_W])) * quarter_t'(signed'({1'b0, SCALE_LOW}));
      quarter_q[0][1] <= quarter_t'(signed'({1'b0, freq_q[HALF_W-1:0]})) * quarter_t'(signed'({1'b0, SCALE_HIGH}));
      quarter_q[0][0] <= quarter_t'(signed'({1'b0, freq_q[HALF_W-1:0]})) * quarter_t'(signed'({1'b0, SCALE_LOW}));
      rate_q[1] <= rate_q[0];
      slot_q[1] <= slot_q[0];
    end
    if (valid_q[1]) begin
      part_high_q <= (PART_W'(quarter_q[1][1]) <<< HALF_W) + PART_W'(quarter_q[0][1]);
      part_low_q <= (PART_W'(quarter_q[1][0]) <<< HALF_W) + PART_W'(quarter_q[0][0]);
      rate_q[2] <= rate_q[1];
      slot_q[2] <= slot_q[1];
    end
    if (valid_q[2]) begin
      loops_report_end.ctx <= {PIPE, slot_q[2]};
      loops_report_end.freq_error <= FREQ_W'((product <<< rate_q[2]) >>> 32);
    end
  end

  assign product = (PRODUCT_W'(part_high_q) <<< 13) + PRODUCT_W'(part_low_q);

endmodule
