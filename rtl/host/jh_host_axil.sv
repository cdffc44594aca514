// AXI4-Lite slave of the host port, with the bridge to the plan window.
// Protection bits and byte offsets carry no meaning in this block, so
// their ports are waived as unused.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module jh_host_axil
  import jh_pkg::*;
  import jh_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [              2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [              2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    output logic                   axil_all_write,
    output logic [AXIL_ADDR_W-1:0] axil_all_write_addr,
    output logic [     DATA_W-1:0] axil_all_write_data,
    output logic [     STRB_W-1:0] axil_all_write_strb,
    input  logic                   regs_axil_write_ok,
    input  logic                   regs_axil_write_hold,
    input  logic                   tbg_axil_write_refused,
    output logic                   axil_regs_read,
    output logic [AXIL_ADDR_W-1:0] axil_regs_read_addr,
    input  logic [     DATA_W-1:0] regs_axil_read_data,
    input  logic                   regs_axil_read_ok,

    output logic             host_plan_win_valid,
    output jh_plan_win_req_t host_plan_win_req,
    input  jh_plan_win_rsp_t plan_host_win_rsp
);

  // Writes and reads go through one request slot each. A write is
  // performed in the cycle after both its address and data are held, and
  // a read in the cycle after its address is held, so a read and a write
  // accepted together meet at one edge and the read sees the old value.
  // A read address is refused while a read response waits, because a read
  // held behind it would be performed after later writes. The refusal is
  // taken from the response register alone, so that no input reaches
  // arready within the cycle.

  // WRITE CHANNELS
  logic aw_held_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_held_q;
  logic [DATA_W-1:0] w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;

  // READ CHANNELS
  logic ar_held_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic r_valid_q;
  logic [1:0] r_resp_q;
  logic [DATA_W-1:0] r_data_q;

  // PLAN WINDOW TRACKING
  typedef enum logic [1:0] {
    WR_IDLE,
    WR_MERGE_WAIT,  // partial plan-window write, reading the old word
    WR_WIN_WAIT
  } wr_state_e;

  localparam logic [1:0] TAG_READ = 2'd0;
  localparam logic [1:0] TAG_WRITE = 2'd1;
  localparam logic [1:0] TAG_MERGE = 2'd2;

  wr_state_e wr_state_q;
  logic rd_win_wait_q;
  logic [PLAN_WIN_LATENCY-1:0] win_pend_valid_q;
  logic [PLAN_WIN_LATENCY-1:0][1:0] win_pend_tag_q;

  // WINDOW PORT ARBITRATION
  logic win_issue_write;
  logic win_issue_read;

  // AXI HANDSHAKES
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;

  // No channel is ready while the block is in reset.
  assign s_axil_awready = rst_n && !aw_held_q;
  assign s_axil_wready = rst_n && !w_held_q;
  assign s_axil_arready = rst_n && !ar_held_q && !r_valid_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rresp = r_resp_q;
  assign s_axil_rdata = r_data_q;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire = b_valid_q && s_axil_bready;
  assign r_fire = r_valid_q && s_axil_rready;

  // WRITE DECODE
  logic [DATA_W-1:0] w_strb_bits;
  logic [DATA_W-1:0] w_data_masked;
  logic wr_is_win;
  logic wr_is_commit;
  logic wr_to_win;
  logic wr_ready;
  logic wr_do_reg;
  logic wr_do_win;
  logic wr_win_full;
  logic [PLAN_COUNT_W-1:0] commit_count;
  logic commit_too_big;

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      w_strb_bits[8*b+:8] = {8{w_strb_q[b]}};
    end
  end

  assign w_data_masked = w_data_q & w_strb_bits;

  assign wr_is_win = aw_addr_q[AXIL_ADDR_W-1:AXIL_ADDR_W-2] == 2'b01;
  assign wr_is_commit = aw_addr_q == ADDR_PLAN_COMMIT;
  assign commit_count = w_data_masked[PLAN_COUNT_W-1:0];
  assign commit_too_big = commit_count > PLAN_COUNT_W'(unsigned'(PLAN_ENTRIES));
  assign wr_win_full = &w_strb_q;

  // A write waits while the register file holds the copy port for a new time offset.
  assign wr_ready = aw_held_q && w_held_q && !b_valid_q && (wr_state_q == WR_IDLE)
      && !regs_axil_write_hold;
  assign wr_to_win = wr_is_win || (wr_is_commit && !commit_too_big);
  assign wr_do_win = wr_ready && wr_to_win && !win_issue_read;
  assign wr_do_reg = wr_ready && !wr_to_win;

  assign axil_all_write = wr_do_reg;
  assign axil_all_write_addr = aw_addr_q;
  assign axil_all_write_data = w_data_q;
  assign axil_all_write_strb = w_strb_q;

  // READ DECODE
  logic rd_ready;
  logic rd_is_win;
  logic rd_do_win;
  logic rd_do_reg;
  logic merge_issue;

  assign rd_ready = ar_held_q && !r_valid_q && !rd_win_wait_q;
  assign rd_is_win = ar_addr_q[AXIL_ADDR_W-1:AXIL_ADDR_W-2] == 2'b01;

  // The read side owns the window port when both want it in one cycle, so
  // that a window read taken with a write reads the word before it.
  assign win_issue_read = rd_ready && rd_is_win && !merge_issue;
  assign win_issue_write = wr_do_win;
  assign rd_do_win = win_issue_read;
  assign rd_do_reg = rd_ready && !rd_is_win;

  assign axil_regs_read = rd_do_reg;
  assign axil_regs_read_addr = ar_addr_q;

  // PLAN WINDOW REQUESTS
  logic win_rsp_write;
  logic win_rsp_read;
  logic win_rsp_merge;
  logic [DATA_W-1:0] merged_word;

  assign win_rsp_read = win_pend_valid_q[PLAN_WIN_LATENCY-1]
      && (win_pend_tag_q[PLAN_WIN_LATENCY-1] == TAG_READ);
  assign win_rsp_write = win_pend_valid_q[PLAN_WIN_LATENCY-1]
      && (win_pend_tag_q[PLAN_WIN_LATENCY-1] == TAG_WRITE);
  assign win_rsp_merge = win_pend_valid_q[PLAN_WIN_LATENCY-1]
      && (win_pend_tag_q[PLAN_WIN_LATENCY-1] == TAG_MERGE);

  // A partial write to the window reads the old word first and merges.
  assign merged_word = (plan_host_win_rsp.rdata & ~w_strb_bits) | w_data_masked;
  assign merge_issue = win_rsp_merge && !plan_host_win_rsp.error;

  always_comb begin
    host_plan_win_valid = 1'b0;
    host_plan_win_req   = '0;
    if (merge_issue) begin
      host_plan_win_valid     = 1'b1;
      host_plan_win_req.write = 1'b1;
      host_plan_win_req.addr  = aw_addr_q[PLAN_WIN_ADDR_W+1:2];
      host_plan_win_req.wdata = merged_word;
    end else if (win_issue_write) begin
      host_plan_win_valid      = 1'b1;
      host_plan_win_req.commit = wr_is_commit;
      host_plan_win_req.write  = wr_is_commit || wr_win_full;
      host_plan_win_req.addr   = wr_is_commit ? '0 : aw_addr_q[PLAN_WIN_ADDR_W+1:2];
      host_plan_win_req.wdata  = wr_is_commit ? DATA_W'(commit_count) : w_data_q;
    end else if (win_issue_read) begin
      host_plan_win_valid    = 1'b1;
      host_plan_win_req.addr = ar_addr_q[PLAN_WIN_ADDR_W+1:2];
    end
  end

  // A merge reissue and a new request never meet: the write side is busy
  // waiting for the merge, and a read is held off in that cycle.
  logic [1:0] issue_tag;
  always_comb begin
    if (merge_issue) begin
      issue_tag = TAG_WRITE;
    end else if (win_issue_write) begin
      issue_tag = (wr_is_commit || wr_win_full) ? TAG_WRITE : TAG_MERGE;
    end else begin
      issue_tag = TAG_READ;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_pend_valid_q <= '0;
      win_pend_tag_q   <= '0;
    end else begin
      win_pend_valid_q  <= {win_pend_valid_q[PLAN_WIN_LATENCY-2:0], host_plan_win_valid};
      win_pend_tag_q[0] <= issue_tag;
      for (int i = 1; i < PLAN_WIN_LATENCY; i++) begin
        win_pend_tag_q[i] <= win_pend_tag_q[i-1];
      end
    end
  end

  // WRITE CHANNEL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q  <= 1'b0;
      aw_addr_q  <= '0;
      w_held_q   <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= RESP_OKAY;
      wr_state_q <= WR_IDLE;
    end else begin
      if (aw_fire) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
      end
      if (w_fire) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (b_fire) begin
        b_valid_q <= 1'b0;
      end

      case (wr_state_q)
        WR_IDLE: begin
          if (wr_do_win) begin
            wr_state_q <= (wr_is_commit || wr_win_full) ? WR_WIN_WAIT : WR_MERGE_WAIT;
          end else if (wr_do_reg) begin
            aw_held_q <= 1'b0;
            w_held_q  <= 1'b0;
            b_valid_q <= 1'b1;
            b_resp_q  <= (regs_axil_write_ok && !tbg_axil_write_refused) ? RESP_OKAY : RESP_SLVERR;
          end
        end
        WR_MERGE_WAIT: begin
          if (win_rsp_merge) begin
            if (plan_host_win_rsp.error) begin
              aw_held_q  <= 1'b0;
              w_held_q   <= 1'b0;
              b_valid_q  <= 1'b1;
              b_resp_q   <= RESP_SLVERR;
              wr_state_q <= WR_IDLE;
            end else begin
              wr_state_q <= WR_WIN_WAIT;
            end
          end
        end
        WR_WIN_WAIT: begin
          if (win_rsp_write) begin
            aw_held_q  <= 1'b0;
            w_held_q   <= 1'b0;
            b_valid_q  <= 1'b1;
            b_resp_q   <= plan_host_win_rsp.error ? RESP_SLVERR : RESP_OKAY;
            wr_state_q <= WR_IDLE;
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  // READ CHANNEL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q     <= 1'b0;
      ar_addr_q     <= '0;
      r_valid_q     <= 1'b0;
      r_resp_q      <= RESP_OKAY;
      r_data_q      <= '0;
      rd_win_wait_q <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
      end
      if (r_fire) begin
        r_valid_q <= 1'b0;
      end
      if (rd_do_reg) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_resp_q  <= regs_axil_read_ok ? RESP_OKAY : RESP_SLVERR;
        r_data_q  <= regs_axil_read_data;
      end
      if (rd_do_win) begin
        rd_win_wait_q <= 1'b1;
      end
      if (win_rsp_read) begin
        ar_held_q     <= 1'b0;
        rd_win_wait_q <= 1'b0;
        r_valid_q     <= 1'b1;
        r_resp_q      <= RESP_OKAY;
        r_data_q      <= plan_host_win_rsp.rdata;
      end
    end
  end

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
