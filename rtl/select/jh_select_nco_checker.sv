// Sample count rule of the NCO, bound to jh_select_nco.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_select_nco_checker (
    input logic clk,
    input logic rst_n,

    input logic ctl_nco_valid,
    input logic nco_pipe_valid
);

  localparam int LATENCY = 3;

  logic [LATENCY-1:0] issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[LATENCY-2:0], ctl_nco_valid};
    end
  end

  // Every input sample leaves exactly LATENCY cycles later, and nothing else leaves, from the
  // first cycle after reset on.
  a_one_out_per_in :
  assert property (@(posedge clk) disable iff (!rst_n) nco_pipe_valid == issued_q[LATENCY-1])
  else $error("NCO output valid %0b where its input gave %0b", nco_pipe_valid, issued_q[LATENCY-1]);

endmodule

bind jh_select_nco jh_select_nco_checker u_nco_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_nco_valid (ctl_nco_valid),
    .nco_pipe_valid(nco_pipe_valid)
);
