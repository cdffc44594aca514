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

  // 6 / (125 D) with D = 8 / 2^rate, taken as 6 / 1000 x 2^rate
  localparam logic [31:0] REPORT_SCALE = 32'd25769804;  // 6 / 1000 x 2^32

  logic signed [63:0] product_q;
  logic [31:0] freq_q;
  logic [RATE_W-1:0] rate_in_q;
  logic [SLOT_W-1:0] slot_in_q;
  logic [RATE_W-1:0] rate_q;
  logic [SLOT_W-1:0] slot_q;
  logic in_valid_q;
  logic valid_q;

  // The input is registered ahead of the product, because the frequency comes from the loop
  // filter's adder in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      valid_q <= 1'b0;
      loops_report_valid <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
      valid_q <= in_valid_q;
      loops_report_valid <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      freq_q <= in_freq;
      rate_in_q <= in_rate;
      slot_in_q <= in_slot;
    end
    if (in_valid_q) begin
      product_q <= 64'(signed'(freq_q)) * signed'(64'(REPORT_SCALE));
      rate_q <= rate_in_q;
      slot_q <= slot_in_q;
    end
    if (valid_q) begin
      loops_report_end.ctx <= {PIPE, slot_q};
      loops_report_end.freq_error <= FREQ_W'((product_q <<< rate_q) >>> 32);
    end
  end

endmodule
