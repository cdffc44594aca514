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
  logic [RATE_W-1:0] rate_q;
  logic [SLOT_W-1:0] slot_q;
  logic valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      loops_report_valid <= 1'b0;
    end else begin
      valid_q <= in_valid;
      loops_report_valid <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      product_q <= 64'(signed'(in_freq)) * signed'(64'(REPORT_SCALE));
      rate_q <= in_rate;
      slot_q <= in_slot;
    end
    if (valid_q) begin
      loops_report_end.ctx <= {PIPE, slot_q};
      loops_report_end.freq_error <= FREQ_W'((product_q <<< rate_q) >>> 32);
    end
  end

endmodule
