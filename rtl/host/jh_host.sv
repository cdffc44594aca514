// Host registers, plan window and configuration over AXI4-Lite.
module jh_host
  import jh_pkg::*;
  import jh_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     host_irq,

    output logic host_all_dp_reset,

    output logic          host_front_copy_valid,
    output jh_cfg_front_t host_front_copy_mask,
    output jh_cfg_front_t host_front_copy_data,
    output logic          host_sob_copy_valid,
    output jh_cfg_sob_t   host_sob_copy_mask,
    output jh_cfg_sob_t   host_sob_copy_data,
    output logic          host_loops_copy_valid,
    output jh_cfg_loops_t host_loops_copy_mask,
    output jh_cfg_loops_t host_loops_copy_data,
    output logic          host_plan_copy_valid,
    output jh_cfg_plan_t  host_plan_copy_mask,
    output jh_cfg_plan_t  host_plan_copy_data,
    input  jh_cfg_front_t copy_host_front,
    input  jh_cfg_sob_t   copy_host_sob,
    input  jh_cfg_loops_t copy_host_loops,
    input  jh_cfg_plan_t  copy_host_plan,

    input logic [TICK_W-1:0] plan_host_tick,

    output logic           host_tbg_start,
    output logic           host_tbg_clear,
    output logic           host_tbg_abort,
    output jh_tbg_burst_t  host_tbg_burst,
    input  jh_tbg_status_t tbg_host_status,

    output logic             host_plan_win_valid,
    output jh_plan_win_req_t host_plan_win_req,
    input  logic             plan_host_win_valid,
    input  jh_plan_win_rsp_t plan_host_win_rsp,

    input jh_front_status_t  front_host_status,
    input jh_plan_status_t   plan_host_status,
    input jh_report_status_t report_host_status,
    input jh_out_status_t    out_host_status
);

  // AXI4-LITE SLAVE
  logic                               axil_all_write;
  logic [AXIL_ADDR_W-1:0]             axil_all_write_addr;
  logic [     DATA_W-1:0]             axil_all_write_data;
  logic [     STRB_W-1:0]             axil_all_write_strb;
  logic                               regs_axil_write_ok;
  logic                               regs_axil_write_hold;
  logic                               tbg_axil_write_refused;
  logic                               axil_regs_read;
  logic [AXIL_ADDR_W-1:0]             axil_regs_read_addr;
  logic [     DATA_W-1:0]             regs_axil_read_data;
  logic                               regs_axil_read_ok;

  // REGISTER FILE
  logic [     NUM_RW-1:0][DATA_W-1:0] regs_all_words;
  logic [     NUM_RW-1:0][DATA_W-1:0] regs_refresh_next_words;
  logic [     NUM_RW-1:0]             regs_refresh_write_hit;
  logic                               regs_refresh_write;
  logic [     TICK_W-1:0]             regs_all_time_offset;
  logic                               regs_refresh_time_apply;
  logic                               tbg_regs_rejected;

  // OPERATIONAL COPIES
  logic [     NUM_RW-1:0][DATA_W-1:0] refresh_regs_readback;
  logic [     DATA_W-1:0]             refresh_regs_fixes;
  logic [     DATA_W-1:0]             refresh_regs_passes;
  logic [           11:0]             refresh_regs_last;
  logic                               refresh_regs_fix;

  jh_host_axil u_axil (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .axil_all_write        (axil_all_write),
      .axil_all_write_addr   (axil_all_write_addr),
      .axil_all_write_data   (axil_all_write_data),
      .axil_all_write_strb   (axil_all_write_strb),
      .regs_axil_write_ok    (regs_axil_write_ok),
      .regs_axil_write_hold  (regs_axil_write_hold),
      .tbg_axil_write_refused(tbg_axil_write_refused),
      .axil_regs_read        (axil_regs_read),
      .axil_regs_read_addr   (axil_regs_read_addr),
      .regs_axil_read_data   (regs_axil_read_data),
      .regs_axil_read_ok     (regs_axil_read_ok),
      .host_plan_win_valid   (host_plan_win_valid),
      .host_plan_win_req     (host_plan_win_req),
      .plan_host_win_rsp     (plan_host_win_rsp)
  );

  jh_host_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .axil_all_write         (axil_all_write),
      .axil_all_write_addr    (axil_all_write_addr),
      .axil_all_write_data    (axil_all_write_data),
      .axil_all_write_strb    (axil_all_write_strb),
      .regs_axil_write_ok     (regs_axil_write_ok),
      .regs_axil_write_hold   (regs_axil_write_hold),
      .axil_regs_read         (axil_regs_read),
      .axil_regs_read_addr    (axil_regs_read_addr),
      .regs_axil_read_data    (regs_axil_read_data),
      .regs_axil_read_ok      (regs_axil_read_ok),
      .regs_all_words         (regs_all_words),
      .regs_refresh_next_words(regs_refresh_next_words),
      .regs_refresh_write_hit (regs_refresh_write_hit),
      .regs_refresh_write     (regs_refresh_write),
      .regs_all_time_offset   (regs_all_time_offset),
      .regs_refresh_time_apply(regs_refresh_time_apply),
      .refresh_regs_readback  (refresh_regs_readback),
      .refresh_regs_fixes     (refresh_regs_fixes),
      .refresh_regs_passes    (refresh_regs_passes),
      .refresh_regs_last      (refresh_regs_last),
      .refresh_regs_fix       (refresh_regs_fix),
      .tbg_regs_rejected      (tbg_regs_rejected),
      .plan_host_tick         (plan_host_tick),
      .tbg_host_status        (tbg_host_status),
      .front_host_status      (front_host_status),
      .plan_host_status       (plan_host_status),
      .report_host_status     (report_host_status),
      .out_host_status        (out_host_status),
      .host_irq               (host_irq)
  );

  jh_host_refresh u_refresh (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_all_words         (regs_all_words),
      .regs_refresh_next_words(regs_refresh_next_words),
      .regs_refresh_write_hit (regs_refresh_write_hit),
      .regs_refresh_write     (regs_refresh_write),
      .regs_all_time_offset   (regs_all_time_offset),
      .regs_refresh_time_apply(regs_refresh_time_apply),
      .refresh_regs_readback  (refresh_regs_readback),
      .refresh_regs_fixes     (refresh_regs_fixes),
      .refresh_regs_passes    (refresh_regs_passes),
      .refresh_regs_last      (refresh_regs_last),
      .refresh_regs_fix       (refresh_regs_fix),
      .host_front_copy_valid  (host_front_copy_valid),
      .host_front_copy_mask   (host_front_copy_mask),
      .host_front_copy_data   (host_front_copy_data),
      .host_sob_copy_valid    (host_sob_copy_valid),
      .host_sob_copy_mask     (host_sob_copy_mask),
      .host_sob_copy_data     (host_sob_copy_data),
      .host_loops_copy_valid  (host_loops_copy_valid),
      .host_loops_copy_mask   (host_loops_copy_mask),
      .host_loops_copy_data   (host_loops_copy_data),
      .host_plan_copy_valid   (host_plan_copy_valid),
      .host_plan_copy_mask    (host_plan_copy_mask),
      .host_plan_copy_data    (host_plan_copy_data),
      .copy_host_front        (copy_host_front),
      .copy_host_sob          (copy_host_sob),
      .copy_host_loops        (copy_host_loops),
      .copy_host_plan         (copy_host_plan)
  );

  jh_host_tbg u_tbg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .axil_all_write        (axil_all_write),
      .axil_all_write_addr   (axil_all_write_addr),
      .axil_all_write_data   (axil_all_write_data),
      .axil_all_write_strb   (axil_all_write_strb),
      .regs_all_words        (regs_all_words),
      .regs_all_time_offset  (regs_all_time_offset),
      .tbg_axil_write_refused(tbg_axil_write_refused),
      .tbg_regs_rejected     (tbg_regs_rejected),
      .host_tbg_start        (host_tbg_start),
      .host_tbg_clear        (host_tbg_clear),
      .host_tbg_abort        (host_tbg_abort),
      .host_tbg_burst        (host_tbg_burst),
      .tbg_host_status       (tbg_host_status)
  );

  assign host_all_dp_reset = regs_all_words[RW_CTRL][0];

endmodule
