// Single-port RAM with a registered read, mapped to platform macros when large.
module jh_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifdef JH_ASAP7_MACROS
  localparam bit UseMacro = DEPTH * WIDTH > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef JH_ASAP7_MACROS
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int MACRO_DEPTH = 2048;
    localparam int MACRO_WIDTH = 39;
    localparam int MACRO_ADDR_W = 11;
    // MACRO TILING
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_q;

    assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
    if (ROWS > 1) begin : g_rows
      assign row_sel = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk   (clk),
            .ce_in (enable && (row_sel == ROW_W'(row))),
            .we_in (write),
            .addr_in(MACRO_ADDR_W'(addr)),
            .wd_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rdata = row_rdata[row_sel_q][WIDTH-1:0];
`endif
  end else begin : g_flops
    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
