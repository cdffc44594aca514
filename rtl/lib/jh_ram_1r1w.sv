// One-read one-write RAM with a registered read, mapped to platform register files when large.
module jh_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

`ifdef JH_ASAP7_MACROS
  localparam bit UseMacro = DEPTH * WIDTH > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef JH_ASAP7_MACROS
    // MACRO CHOICE
    // An array of up to 32 words takes the 32-word register file, which stores a bit in less
    // area than a flop or a 64-word register file holding 8 or 16 words. Deeper arrays take
    // the 64-word register file. The 128-word one is not used because its M4 supply rails end
    // one spacing from its pin column, so a wire to half of its pins breaks the end-of-line
    // keep-out rule and the router cannot clear it.
    localparam bit ShortMacro = DEPTH <= 32;
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int MACRO_DEPTH = ShortMacro ? 32 : 64;
    localparam int MACRO_WIDTH = ShortMacro ? 46 : 64;
    localparam int MACRO_ADDR_W = ShortMacro ? 5 : 6;
    // MACRO TILING
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;

    assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
    if (ROWS > 1) begin : g_rows
      assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (ShortMacro) begin : g_short
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .rclk     (clk),
              .wen_in   (wr_en && (wr_row == ROW_W'(row))),
              .ren_in   (rd_en && (rd_row == ROW_W'(row))),
              .waddr_in (MACRO_ADDR_W'(wr_addr)),
              .raddr_in (MACRO_ADDR_W'(rd_addr)),
              .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_tall
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .rclk     (clk),
              .wen_in   (wr_en && (wr_row == ROW_W'(row))),
              .ren_in   (rd_en && (rd_row == ROW_W'(row))),
              .waddr_in (MACRO_ADDR_W'(wr_addr)),
              .raddr_in (MACRO_ADDR_W'(rd_addr)),
              .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    if (ROWS > 1) begin : g_row_mux
      assign rd_data = row_rdata[rd_row_q][WIDTH-1:0];
    end else begin : g_one_row_out
      assign rd_data = row_rdata[0][WIDTH-1:0];
    end
`endif
  end else begin : g_flops
    // FLOP ARRAY
    // A read of the address being written returns the old word.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

endmodule
