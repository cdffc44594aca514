// One plan bank: tick, offset and field words of every entry.
module jh_plan_bank
  import jh_pkg::*;
#(
    parameter int NUM_ENTRIES = PLAN_ENTRIES,
    parameter int DUR_W = 21,
    localparam int FIELDS_W = BIN_IDX_W + MOD_W + RATE_W + LEN_W,
    localparam int ADDR_W = $clog2(NUM_ENTRIES)
) (
    input logic clk,

    input  logic                      enable,
    input  logic [               2:0] write_word,    // one-hot: tick, offset, fields with duration
    input  logic [        ADDR_W-1:0] addr,
    input  logic [   PLAN_TICK_W-1:0] wdata_tick,
    input  logic [      OFFSET_W-1:0] wdata_offset,
    input  logic [FIELDS_W+DUR_W-1:0] wdata_fields,
    output logic [   PLAN_TICK_W-1:0] rdata_tick,
    output logic [      OFFSET_W-1:0] rdata_offset,
    output logic [FIELDS_W+DUR_W-1:0] rdata_fields
);

  jh_ram_sp #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(PLAN_TICK_W)
  ) u_tick_ram (
      .clk   (clk),
      .enable(enable),
      .write (write_word[0]),
      .addr  (addr),
      .wdata (wdata_tick),
      .rdata (rdata_tick)
  );

  jh_ram_sp #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(OFFSET_W)
  ) u_offset_ram (
      .clk   (clk),
      .enable(enable),
      .write (write_word[1]),
      .addr  (addr),
      .wdata (wdata_offset),
      .rdata (rdata_offset)
  );

  jh_ram_sp #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(FIELDS_W + DUR_W)
  ) u_fields_ram (
      .clk   (clk),
      .enable(enable),
      .write (write_word[2]),
      .addr  (addr),
      .wdata (wdata_fields),
      .rdata (rdata_fields)
  );

endmodule
