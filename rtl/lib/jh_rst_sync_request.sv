// Reset synchronizer that also asserts on a clock edge from a synchronous request.
module jh_rst_sync_request (
    input  logic clk,
    input  logic rst_in_n,
    input  logic rst_request,
    output logic rst_out_n
);

  // The last stage is also read as data, where the top forms the hold bit from it.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage_q <= '0;
    end else if (rst_request) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_out_n = stage_q[1];

endmodule
