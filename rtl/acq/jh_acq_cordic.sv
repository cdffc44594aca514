// Pipelined vectoring CORDIC, one iteration per stage.
module jh_acq_cordic #(
    parameter int IN_W = 24,
    parameter int ITER = 16
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [IN_W-1:0] in_x,
    input  logic signed [IN_W-1:0] in_y,
    output logic                   out_valid,
    output logic        [    15:0] out_angle,     // 2^16 per turn
    output logic        [IN_W+1:0] out_magnitude  // times the CORDIC gain
);

  localparam int W = IN_W + 2;
  localparam int ANGLE_W = 20;

  // ARCTANGENT OF 2^-i IN 2^20 PER TURN
  localparam logic [15:0][ANGLE_W-1:0] ATAN = {
    20'd5,
    20'd10,
    20'd20,
    20'd41,
    20'd81,
    20'd163,
    20'd326,
    20'd652,
    20'd1304,
    20'd2607,
    20'd5213,
    20'd10417,
    20'd20753,
    20'd40884,
    20'd77376,
    20'd131072
  };

  typedef logic signed [W-1:0] coord_t;

  logic [ITER:0] valid_q;
  coord_t [ITER:0] x_q;
  // the final residual is not needed
  // verilator lint_off UNUSEDSIGNAL
  coord_t [ITER:0] y_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [ITER:0][ANGLE_W-1:0] z_q;

  // PRE-ROTATION INTO THE RIGHT HALF-PLANE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q[0] <= 1'b0;
    else valid_q[0] <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (in_x < 0) begin
        x_q[0] <= -coord_t'(in_x);
        y_q[0] <= -coord_t'(in_y);
        z_q[0] <= ANGLE_W'(1) << (ANGLE_W - 1);
      end else begin
        x_q[0] <= coord_t'(in_x);
        y_q[0] <= coord_t'(in_y);
        z_q[0] <= '0;
      end
    end
  end

  // ITERATIONS
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q[i+1] <= 1'b0;
      else valid_q[i+1] <= valid_q[i];
    end

    always_ff @(posedge clk) begin
      if (valid_q[i]) begin
        if (!y_q[i][W-1]) begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] + ATAN[i];
        end else begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] - ATAN[i];
        end
      end
    end
  end

  // ROUNDED OUTPUT
  // the guard bits of the angle are rounded off
  // verilator lint_off UNUSEDSIGNAL
  logic [ANGLE_W-1:0] angle_round;
  // verilator lint_on UNUSEDSIGNAL
  assign angle_round = z_q[ITER] + ANGLE_W'(1 << (ANGLE_W - 17));

  assign out_valid = valid_q[ITER];
  assign out_angle = angle_round[ANGLE_W-1-:16];
  assign out_magnitude = x_q[ITER];

endmodule
