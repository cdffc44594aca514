// Four-point transform, two adder levels, no register.
module jh_chan_dft4 #(
    parameter int IN_W  = 21,
    parameter int OUT_W = 23
) (
    input  logic signed [ IN_W-1:0] in_value [4][2],
    output logic signed [OUT_W-1:0] out_value[4][2]
);

  localparam int RE = 0;
  localparam int IM = 1;

  logic signed [OUT_W-1:0] sum02 [2];
  logic signed [OUT_W-1:0] diff02[2];
  logic signed [OUT_W-1:0] sum13 [2];
  logic signed [OUT_W-1:0] diff13[2];

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      sum02[part] = OUT_W'(in_value[0][part]) + OUT_W'(in_value[2][part]);
      diff02[part] = OUT_W'(in_value[0][part]) - OUT_W'(in_value[2][part]);
      sum13[part] = OUT_W'(in_value[1][part]) + OUT_W'(in_value[3][part]);
      diff13[part] = OUT_W'(in_value[1][part]) - OUT_W'(in_value[3][part]);
      out_value[0][part] = sum02[part] + sum13[part];
      out_value[2][part] = sum02[part] - sum13[part];
    end

    // W4 = -j
    out_value[1][RE] = diff02[RE] + diff13[IM];
    out_value[1][IM] = diff02[IM] - diff13[RE];
    out_value[3][RE] = diff02[RE] - diff13[IM];
    out_value[3][IM] = diff02[IM] + diff13[RE];
  end

endmodule
