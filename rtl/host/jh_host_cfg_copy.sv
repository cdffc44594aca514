// Operational copy of one unit's configuration, placed at the unit's configuration input.
module jh_host_cfg_copy #(
    parameter int WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic clk,
    input logic rst_n,

    input logic             host_copy_valid,
    input logic [WIDTH-1:0] host_copy_mask,
    input logic [WIDTH-1:0] host_copy_data,

    output logic [WIDTH-1:0] copy_all_cfg
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_all_cfg <= RESET_VALUE;
    end else if (host_copy_valid) begin
      copy_all_cfg <= (copy_all_cfg & ~host_copy_mask) | (host_copy_data & host_copy_mask);
    end
  end

endmodule
