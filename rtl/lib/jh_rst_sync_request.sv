// Reset synchronizer that also asserts on a clock edge from a synchronous request.
module jh_rst_sync_request (
    input  logic clk,
    input  logic rst_in_n,
    input  logic rst_request,
    output logic rst_out_n,
    output logic rst_data_n   // copy of rst_out_n from its own flop, for logic that reads it
);

  // The first stage also feeds the copy's data input.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */
  logic copy_q;

  // The copy takes the last stage's input, so that data loads stay off the reset tree.
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage_q <= '0;
      copy_q  <= 1'b0;
    end else if (rst_request) begin
      stage_q <= '0;
      copy_q  <= 1'b0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
      copy_q  <= stage_q[0];
    end
  end

  assign rst_out_n  = stage_q[1];
  assign rst_data_n = copy_q;

endmodule
