// First-word-fall-through FIFO over a one-read one-write RAM.
module jh_out_fifo #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,

    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int STAGE_DEPTH = 3;  // covers the RAM read latency at one pop per cycle
  localparam int STAGE_W = 2;

  // RAM
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic fetch;
  logic fetch_q;
  logic ram_push;
  logic [WIDTH-1:0] ram_rdata;

  // OUTPUT STAGE
  logic [STAGE_DEPTH-1:0][WIDTH-1:0] stage_q;
  logic [STAGE_W-1:0] stage_count_q;
  logic bypass;
  logic [STAGE_W-1:0] stage_after_pop;

  // An empty FIFO writes straight into the output stage.
  assign bypass = push && (ram_count_q == '0) && !fetch_q
      && (stage_count_q < STAGE_W'(unsigned'(STAGE_DEPTH)));
  assign ram_push = push && !bypass;
  assign fetch = (ram_count_q != '0) && (int'(stage_count_q) + int'(fetch_q) < STAGE_DEPTH);
  assign full = ram_count_q == COUNT_W'(unsigned'(DEPTH));
  assign head_valid = stage_count_q != '0;
  assign head_data = stage_q[0];
  assign stage_after_pop = stage_count_q - STAGE_W'(pop && head_valid);

  jh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_push),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      ram_count_q   <= '0;
      fetch_q       <= 1'b0;
      stage_count_q <= '0;
    end else begin
      if (ram_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q   <= ram_count_q + COUNT_W'(ram_push) - COUNT_W'(fetch);
      fetch_q       <= fetch;
      stage_count_q <= stage_after_pop + STAGE_W'(fetch_q) + STAGE_W'(bypass);
    end
  end

  always_ff @(posedge clk) begin
    if (pop && head_valid) begin
      for (int i = 0; i < STAGE_DEPTH - 1; i++) begin
        stage_q[i] <= stage_q[i+1];
      end
    end
    if (fetch_q) begin
      stage_q[stage_after_pop] <= ram_rdata;
    end else if (bypass) begin
      stage_q[stage_after_pop] <= push_data;
    end
  end

endmodule
