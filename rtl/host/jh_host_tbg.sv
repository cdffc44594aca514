// Test burst generator commands: START, ABORT and the settings taken at START.
module jh_host_tbg
  import jh_pkg::*;
  import jh_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                               axil_all_write,
    input logic [AXIL_ADDR_W-1:0]             axil_all_write_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [     DATA_W-1:0]             axil_all_write_data,
    input logic [     STRB_W-1:0]             axil_all_write_strb,
    input logic [     NUM_RW-1:0][DATA_W-1:0] regs_all_words,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [     TICK_W-1:0]             regs_all_time_offset,

    output logic tbg_axil_write_refused,
    output logic tbg_regs_rejected,

    output logic           host_tbg_start,
    output logic           host_tbg_clear,
    output logic           host_tbg_abort,
    output jh_tbg_burst_t  host_tbg_burst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  jh_tbg_status_t tbg_host_status
    /* verilator lint_on UNUSEDSIGNAL */
);

  // COMMAND DECODE
  logic [1:0] ctrl_bits;
  logic wr_is_tbg_ctrl;
  logic tbg_busy;
  logic tbg_start_write;
  logic tbg_abort_write;
  logic tbg_format_bad;
  logic [LEN_W-1:0] tbg_length;
  jh_mod_e tbg_modulation;

  logic tbg_pending_q;  // START accepted, the generator commanded in the next cycle
  logic tbg_pending_arm_q;
  logic tbg_rejected_q;

  assign wr_is_tbg_ctrl = axil_all_write_addr == ADDR_TBG_CTRL;
  assign ctrl_bits = axil_all_write_data[1:0] & {2{axil_all_write_strb[0]}};

  assign tbg_busy = tbg_host_status.armed || tbg_host_status.sending || tbg_pending_q
      || host_tbg_start;
  assign tbg_abort_write = wr_is_tbg_ctrl && ctrl_bits[1];
  assign tbg_start_write = wr_is_tbg_ctrl && ctrl_bits[0] && !ctrl_bits[1];
  assign tbg_axil_write_refused = tbg_start_write && tbg_busy;
  assign tbg_length = regs_all_words[RW_TBG_FORMAT][LEN_W-1:0];
  assign tbg_modulation = jh_mod_e'(regs_all_words[RW_TBG_FORMAT][21:20]);
  assign tbg_format_bad = (tbg_modulation == MOD_RSVD)
      || (tbg_length < LEN_W'(unsigned'(LEN_MIN))) || (tbg_length > LEN_W'(unsigned'(LEN_MAX)));

  // START TICK
  // The start tick is host time less the time offset, taken over two cycles: the low half
  // and its borrow at the START write, the high half in the next cycle. The offset cannot
  // change in between, because no register write is taken while a new offset is on its way.
  localparam int START_LOW_W = TICK_W / 2;
  localparam int START_HIGH_W = TICK_W - START_LOW_W;

  logic start_accept;
  logic [TICK_W-1:0] start_host;
  logic [START_LOW_W:0] start_low_diff;
  logic [START_HIGH_W-1:0] start_high_diff;
  logic [START_LOW_W:0] start_low_q;  // top bit is the borrow
  logic [START_HIGH_W-1:0] start_high_q;
  logic [START_HIGH_W-1:0] offset_high_q;

  assign start_accept = axil_all_write && tbg_start_write && !tbg_busy;
  assign start_host = {regs_all_words[RW_TBG_START_HI][15:0], regs_all_words[RW_TBG_START_LO]};
  assign start_low_diff = {1'b0, start_host[START_LOW_W-1:0]}
      - {1'b0, regs_all_time_offset[START_LOW_W-1:0]};
  assign start_high_diff = start_high_q - offset_high_q - START_HIGH_W'(start_low_q[START_LOW_W]);

  // GENERATOR COMMANDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_tbg_start <= 1'b0;
      host_tbg_clear <= 1'b0;
      host_tbg_abort <= 1'b0;
      host_tbg_burst <= '0;
      tbg_rejected_q <= 1'b0;
      tbg_pending_q <= 1'b0;
      tbg_pending_arm_q <= 1'b0;
      start_low_q <= '0;
      start_high_q <= '0;
      offset_high_q <= '0;
    end else begin
      host_tbg_abort <= axil_all_write && tbg_abort_write;
      host_tbg_clear <= tbg_pending_q;
      host_tbg_start <= tbg_pending_q && tbg_pending_arm_q;
      tbg_pending_q  <= start_accept;

      if (tbg_pending_q) begin
        host_tbg_burst.start_tick <= {start_high_diff, start_low_q[START_LOW_W-1:0]};
      end
      if (start_accept) begin
        start_low_q <= start_low_diff;
        start_high_q <= start_host[TICK_W-1:START_LOW_W];
        offset_high_q <= regs_all_time_offset[TICK_W-1:START_LOW_W];
        tbg_pending_arm_q <= !tbg_format_bad;
        tbg_rejected_q <= tbg_format_bad;
        host_tbg_burst.length <= tbg_length;
        host_tbg_burst.rate <= jh_rate_e'(regs_all_words[RW_TBG_FORMAT][17:16]);
        host_tbg_burst.modulation <= tbg_modulation;
        host_tbg_burst.bin <= regs_all_words[RW_TBG_FORMAT][28:24];
        host_tbg_burst.fixed <= regs_all_words[RW_TBG_FORMAT][31];
        host_tbg_burst.offset <= signed'(regs_all_words[RW_TBG_OFFSET]);
        host_tbg_burst.level <= regs_all_words[RW_TBG_LEVEL][TBG_LEVEL_W-1:0];
        host_tbg_burst.pattern <= regs_all_words[RW_TBG_PATTERN];
        host_tbg_burst.flip <= regs_all_words[RW_TBG_FLIP];
        host_tbg_burst.preamble <= {regs_all_words[RW_PREAMBLE_HI], regs_all_words[RW_PREAMBLE_LO]};
      end
    end
  end

  assign tbg_regs_rejected = tbg_rejected_q;

endmodule
