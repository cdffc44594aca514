// Hub build of the burst demultiplexer-demodulator.
module jh_top
  import jh_pkg::*;
#(
    parameter int PIPES = NUM_PIPES  // fewer only for a gate-level run at reduced size
) (
    input logic clk,
    input logic rst_n,

    // ADC, FRAME STROBE AND AMPLIFIER
    input  jh_adc_pair_t              adc_pair,
    input  logic                      frame_strobe,
    output logic         [GAIN_W-1:0] amp_gain,

    // HOST REGISTERS AND PLAN WINDOW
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
    output logic                     irq,

    // SOFT-BIT STREAM
    output logic                   m_axis_llr_tvalid,
    input  logic                   m_axis_llr_tready,
    output logic [     AXIS_W-1:0] m_axis_llr_tdata,
    output logic [AXIS_KEEP_W-1:0] m_axis_llr_tkeep,
    output logic                   m_axis_llr_tlast,
    output logic                   m_axis_llr_tuser,

    // RECORD STREAM
    output logic              m_axis_rec_tvalid,
    input  logic              m_axis_rec_tready,
    output logic [AXIS_W-1:0] m_axis_rec_tdata,
    output logic              m_axis_rec_tlast
);

  localparam int CONTEXTS = PIPES * SLOTS_PER_PIPE;

  // RESETS
  logic sys_rst_n;
  logic dp_rst_n;
  logic dp_rst_data_n;
  logic dp_hold;  // system side ignores the datapath
  logic host_all_dp_reset;

  jh_rst_sync u_sys_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(sys_rst_n)
  );

  // DATAPATH_RESET clears the synchronizer on a clock edge, so both edges of dp_rst_n leave a
  // register. The hold bit is high from the cycle after the CTRL write until dp_rst_n is
  // released, and every system-side capture of a datapath signal is gated by it.
  jh_rst_sync_request u_dp_rst_sync (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .rst_request(host_all_dp_reset),
      .rst_out_n  (dp_rst_n),
      .rst_data_n (dp_rst_data_n)
  );

  assign dp_hold = host_all_dp_reset || !dp_rst_data_n;

  // INTER-UNIT WIRES
  logic [TICK_W-1:0] plan_all_tick;
  logic plan_all_arm_valid;
  jh_arm_t plan_all_arm;
  logic plan_all_release_valid;
  logic [CTX_W-1:0] plan_all_release_ctx;
  logic plan_report_sched_valid;
  jh_sched_t plan_report_sched;
  jh_plan_status_t plan_host_status;
  logic host_plan_win_valid;
  jh_plan_win_req_t host_plan_win_req;
  logic plan_host_win_valid;
  jh_plan_win_rsp_t plan_host_win_rsp;

  logic front_chan_valid;
  jh_front_pair_t front_chan_pair;
  jh_front_status_t front_host_status;

  logic chan_tbg_valid;
  jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_tbg_bins;
  logic tbg_select_valid;
  jh_bin_sample_t [BINS_PER_CYCLE-1:0] tbg_select_bins;

  logic [NUM_PIPES-1:0] select_all_valid;
  jh_sel_sample_t [NUM_PIPES-1:0] select_all_sample;
  logic [NUM_PIPES-1:0] select_hold_valid;
  jh_wide_sample_t [NUM_PIPES-1:0] select_hold_sample;
  logic select_front_active;

  logic [NUM_PIPES-1:0] sob_acq_valid;
  jh_sob_acq_t [NUM_PIPES-1:0] sob_acq_sums;
  logic [NUM_PIPES-1:0] acq_sob_ready;
  logic [NUM_PIPES-1:0] sob_all_outcome_valid;
  jh_outcome_t [NUM_PIPES-1:0] sob_all_outcome;

  logic acq_all_valid;
  jh_acq_result_t acq_all_result;

  logic [NUM_PIPES-1:0][SLOTS_PER_PIPE-1:0] hold_loops_ready;
  logic [NUM_PIPES-1:0] hold_loops_valid;
  jh_wide_sample_t [NUM_PIPES-1:0] hold_loops_sample;
  logic [NUM_PIPES-1:0] loops_hold_pop_valid;
  logic [NUM_PIPES-1:0][SLOT_W-1:0] loops_hold_pop_slot;

  logic [NUM_PIPES-1:0] loops_demap_valid;
  jh_symbol_t [NUM_PIPES-1:0] loops_demap_symbol;
  logic [NUM_PIPES-1:0] loops_report_valid;
  jh_loop_end_t [NUM_PIPES-1:0] loops_report_end;

  logic [NUM_LANES-1:0] demap_out_valid;
  jh_llr_group_t [NUM_LANES-1:0] demap_out_llr;
  logic [NUM_LANES-1:0] demap_report_valid;
  jh_demap_end_t [NUM_LANES-1:0] demap_report_end;

  logic out_report_valid;
  jh_reserve_t out_report_reserve;
  jh_out_status_t out_host_status;

  logic report_plan_slot_valid;
  jh_report_status_t report_host_status;

  logic host_front_copy_valid;
  jh_cfg_front_t host_front_copy_mask;
  jh_cfg_front_t host_front_copy_data;
  jh_cfg_front_t front_cfg_copy;
  logic host_sob_copy_valid;
  jh_cfg_sob_t host_sob_copy_mask;
  jh_cfg_sob_t host_sob_copy_data;
  jh_cfg_sob_t sob_cfg_copy;
  logic host_loops_copy_valid;
  jh_cfg_loops_t host_loops_copy_mask;
  jh_cfg_loops_t host_loops_copy_data;
  jh_cfg_loops_t loops_cfg_copy;
  logic host_plan_copy_valid;
  jh_cfg_plan_t host_plan_copy_mask;
  jh_cfg_plan_t host_plan_copy_data;
  jh_cfg_plan_t plan_cfg_copy;

  logic host_tbg_start;
  logic host_tbg_clear;
  logic host_tbg_abort;
  jh_tbg_burst_t host_tbg_burst;
  jh_tbg_status_t tbg_host_status;

  // PIPES LEFT OUT
  if (PIPES < NUM_PIPES) begin : g_idle_pipes
    assign select_all_valid[NUM_PIPES-1:PIPES] = '0;
    assign select_all_sample[NUM_PIPES-1:PIPES] = '0;
    assign select_hold_valid[NUM_PIPES-1:PIPES] = '0;
    assign select_hold_sample[NUM_PIPES-1:PIPES] = '0;
    assign sob_acq_valid[NUM_PIPES-1:PIPES] = '0;
    assign sob_acq_sums[NUM_PIPES-1:PIPES] = '0;
    assign sob_all_outcome_valid[NUM_PIPES-1:PIPES] = '0;
    assign sob_all_outcome[NUM_PIPES-1:PIPES] = '0;
    assign hold_loops_ready[NUM_PIPES-1:PIPES] = '0;
    assign hold_loops_valid[NUM_PIPES-1:PIPES] = '0;
    assign hold_loops_sample[NUM_PIPES-1:PIPES] = '0;
    assign loops_hold_pop_valid[NUM_PIPES-1:PIPES] = '0;
    assign loops_hold_pop_slot[NUM_PIPES-1:PIPES] = '0;
    assign loops_demap_valid[NUM_PIPES-1:PIPES] = '0;
    assign loops_demap_symbol[NUM_PIPES-1:PIPES] = '0;
    assign loops_report_valid[NUM_PIPES-1:PIPES] = '0;
    assign loops_report_end[NUM_PIPES-1:PIPES] = '0;
  end

  // HOST
  jh_host u_host (
      .clk                  (clk),
      .rst_n                (sys_rst_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .host_irq             (irq),
      .host_all_dp_reset    (host_all_dp_reset),
      .host_front_copy_valid(host_front_copy_valid),
      .host_front_copy_mask (host_front_copy_mask),
      .host_front_copy_data (host_front_copy_data),
      .host_sob_copy_valid  (host_sob_copy_valid),
      .host_sob_copy_mask   (host_sob_copy_mask),
      .host_sob_copy_data   (host_sob_copy_data),
      .host_loops_copy_valid(host_loops_copy_valid),
      .host_loops_copy_mask (host_loops_copy_mask),
      .host_loops_copy_data (host_loops_copy_data),
      .host_plan_copy_valid (host_plan_copy_valid),
      .host_plan_copy_mask  (host_plan_copy_mask),
      .host_plan_copy_data  (host_plan_copy_data),
      .copy_host_front      (front_cfg_copy),
      .copy_host_sob        (sob_cfg_copy),
      .copy_host_loops      (loops_cfg_copy),
      .copy_host_plan       (plan_cfg_copy),
      .plan_host_tick       (plan_all_tick),
      .host_tbg_start       (host_tbg_start),
      .host_tbg_clear       (host_tbg_clear),
      .host_tbg_abort       (host_tbg_abort),
      .host_tbg_burst       (host_tbg_burst),
      .tbg_host_status      (tbg_host_status),
      .host_plan_win_valid  (host_plan_win_valid),
      .host_plan_win_req    (host_plan_win_req),
      .plan_host_win_valid  (plan_host_win_valid),
      .plan_host_win_rsp    (plan_host_win_rsp),
      .front_host_status    (front_host_status),      // gated in the front, the rest system side
      .plan_host_status     (plan_host_status),
      .report_host_status   (report_host_status),
      .out_host_status      (out_host_status)
  );

  // OPERATIONAL CONFIGURATION COPIES
  jh_host_cfg_copy #(
      .WIDTH      ($bits(jh_cfg_front_t)),
      .RESET_VALUE(CFG_FRONT_RESET)
  ) u_front_cfg_copy (
      .clk            (clk),
      .rst_n          (sys_rst_n),
      .host_copy_valid(host_front_copy_valid),
      .host_copy_mask (host_front_copy_mask),
      .host_copy_data (host_front_copy_data),
      .copy_all_cfg   (front_cfg_copy)
  );

  jh_host_cfg_copy #(
      .WIDTH      ($bits(jh_cfg_sob_t)),
      .RESET_VALUE(CFG_SOB_RESET)
  ) u_sob_cfg_copy (
      .clk            (clk),
      .rst_n          (sys_rst_n),
      .host_copy_valid(host_sob_copy_valid),
      .host_copy_mask (host_sob_copy_mask),
      .host_copy_data (host_sob_copy_data),
      .copy_all_cfg   (sob_cfg_copy)
  );

  jh_host_cfg_copy #(
      .WIDTH      ($bits(jh_cfg_loops_t)),
      .RESET_VALUE(CFG_LOOPS_RESET)
  ) u_loops_cfg_copy (
      .clk            (clk),
      .rst_n          (sys_rst_n),
      .host_copy_valid(host_loops_copy_valid),
      .host_copy_mask (host_loops_copy_mask),
      .host_copy_data (host_loops_copy_data),
      .copy_all_cfg   (loops_cfg_copy)
  );

  jh_host_cfg_copy #(
      .WIDTH      ($bits(jh_cfg_plan_t)),
      .RESET_VALUE(CFG_PLAN_RESET)
  ) u_plan_cfg_copy (
      .clk            (clk),
      .rst_n          (sys_rst_n),
      .host_copy_valid(host_plan_copy_valid),
      .host_copy_mask (host_plan_copy_mask),
      .host_copy_data (host_plan_copy_data),
      .copy_all_cfg   (plan_cfg_copy)
  );

  // PLAN AND TIMEBASE
  jh_plan #(
      .NUM_CONTEXTS(CONTEXTS)
  ) u_plan (
      .clk                    (clk),
      .rst_n                  (sys_rst_n),
      .dp_hold                (dp_hold),
      .frame_plan_strobe      (frame_strobe),
      .host_plan_cfg          (plan_cfg_copy),
      .host_plan_search       (sob_cfg_copy.search_steps),
      .host_plan_win_valid    (host_plan_win_valid),
      .host_plan_win_req      (host_plan_win_req),
      .plan_host_win_valid    (plan_host_win_valid),
      .plan_host_win_rsp      (plan_host_win_rsp),
      .plan_host_status       (plan_host_status),
      .plan_all_tick          (plan_all_tick),
      .plan_all_arm_valid     (plan_all_arm_valid),
      .plan_all_arm           (plan_all_arm),
      .plan_all_release_valid (plan_all_release_valid),
      .plan_all_release_ctx   (plan_all_release_ctx),
      .plan_report_sched_valid(plan_report_sched_valid),
      .plan_report_sched      (plan_report_sched),
      .report_plan_slot_valid (report_plan_slot_valid)
  );

  // SIGNAL PATH
  jh_front u_front (
      .clk                (clk),
      .sys_rst_n          (sys_rst_n),
      .rst_n              (dp_rst_n),
      .dp_hold            (dp_hold),
      .adc_front_pair     (adc_pair),
      .plan_front_tick    (plan_all_tick),
      .select_front_active(select_front_active),
      .host_front_cfg     (front_cfg_copy),
      .front_chan_valid   (front_chan_valid),
      .front_chan_pair    (front_chan_pair),
      .front_amp_gain     (amp_gain),
      .front_host_status  (front_host_status)
  );

  jh_chan u_chan (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .front_chan_valid (front_chan_valid),
      .front_chan_pair  (front_chan_pair),
      .chan_select_valid(chan_tbg_valid),
      .chan_select_bins (chan_tbg_bins)
  );

  jh_tbg u_tbg (
      .clk                   (clk),
      .rst_n                 (sys_rst_n),
      .dp_hold               (dp_hold),
      .host_tbg_start        (host_tbg_start),
      .host_tbg_clear        (host_tbg_clear),
      .host_tbg_abort        (host_tbg_abort),
      .host_tbg_burst        (host_tbg_burst),
      .tbg_host_status       (tbg_host_status),
      .chan_tbg_valid        (chan_tbg_valid),
      .chan_tbg_bins         (chan_tbg_bins),
      .tbg_select_valid      (tbg_select_valid),
      .tbg_select_bins       (tbg_select_bins),
      .plan_all_arm_valid    (plan_all_arm_valid),
      .plan_all_arm          (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .demap_all_valid       (demap_out_valid),
      .demap_all_llr         (demap_out_llr)
  );

  jh_select #(
      .PIPES(PIPES)
  ) u_select (
      .clk                   (clk),
      .rst_n                 (dp_rst_n),
      .chan_select_valid     (tbg_select_valid),
      .chan_select_bins      (tbg_select_bins),
      .plan_all_tick         (plan_all_tick),
      .plan_all_arm_valid    (plan_all_arm_valid),
      .plan_all_arm          (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .select_all_valid      (select_all_valid[PIPES-1:0]),
      .select_all_sample     (select_all_sample[PIPES-1:0]),
      .select_hold_valid     (select_hold_valid[PIPES-1:0]),
      .select_hold_sample    (select_hold_sample[PIPES-1:0]),
      .select_front_active   (select_front_active)
  );

  // BURST PATH
  jh_sob #(
      .PIPES(PIPES)
  ) u_sob (
      .clk                   (clk),
      .rst_n                 (dp_rst_n),
      .select_all_valid      (select_all_valid[PIPES-1:0]),
      .select_all_sample     (select_all_sample[PIPES-1:0]),
      .plan_all_arm_valid    (plan_all_arm_valid),
      .plan_all_arm          (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .host_sob_cfg          (sob_cfg_copy),
      .sob_acq_valid         (sob_acq_valid[PIPES-1:0]),
      .sob_acq_sums          (sob_acq_sums[PIPES-1:0]),
      .acq_sob_ready         (acq_sob_ready[PIPES-1:0]),
      .sob_all_outcome_valid (sob_all_outcome_valid[PIPES-1:0]),
      .sob_all_outcome       (sob_all_outcome[PIPES-1:0])
  );

  jh_hold #(
      .PIPES(PIPES)
  ) u_hold (
      .clk                   (clk),
      .rst_n                 (dp_rst_n),
      .select_hold_valid     (select_hold_valid[PIPES-1:0]),
      .select_hold_sample    (select_hold_sample[PIPES-1:0]),
      .sob_all_outcome_valid (sob_all_outcome_valid[PIPES-1:0]),
      .sob_all_outcome       (sob_all_outcome[PIPES-1:0]),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .loops_hold_pop_valid  (loops_hold_pop_valid[PIPES-1:0]),
      .loops_hold_pop_slot   (loops_hold_pop_slot[PIPES-1:0]),
      .hold_loops_ready      (hold_loops_ready[PIPES-1:0]),
      .hold_loops_valid      (hold_loops_valid[PIPES-1:0]),
      .hold_loops_sample     (hold_loops_sample[PIPES-1:0])
  );

  jh_acq u_acq (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .sob_acq_valid     (sob_acq_valid),
      .sob_acq_sums      (sob_acq_sums),
      .acq_sob_ready     (acq_sob_ready),
      .plan_all_arm_valid(plan_all_arm_valid),
      .plan_all_arm      (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .host_acq_gain_ref (front_cfg_copy.gain_ref),
      .acq_all_valid     (acq_all_valid),
      .acq_all_result    (acq_all_result)
  );

  jh_loops #(
      .PIPES(PIPES)
  ) u_loops (
      .clk                   (clk),
      .rst_n                 (dp_rst_n),
      .acq_all_valid         (acq_all_valid),
      .acq_all_result        (acq_all_result),
      .hold_loops_ready      (hold_loops_ready[PIPES-1:0]),
      .hold_loops_valid      (hold_loops_valid[PIPES-1:0]),
      .hold_loops_sample     (hold_loops_sample[PIPES-1:0]),
      .loops_hold_pop_valid  (loops_hold_pop_valid[PIPES-1:0]),
      .loops_hold_pop_slot   (loops_hold_pop_slot[PIPES-1:0]),
      .plan_all_arm_valid    (plan_all_arm_valid),
      .plan_all_arm          (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .host_loops_cfg        (loops_cfg_copy),
      .loops_demap_valid     (loops_demap_valid[PIPES-1:0]),
      .loops_demap_symbol    (loops_demap_symbol[PIPES-1:0]),
      .loops_report_valid    (loops_report_valid[PIPES-1:0]),
      .loops_report_end      (loops_report_end[PIPES-1:0])
  );

  jh_demap u_demap (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .loops_demap_valid (loops_demap_valid),
      .loops_demap_symbol(loops_demap_symbol),
      .acq_all_valid     (acq_all_valid),
      .acq_all_result    (acq_all_result),
      .plan_all_arm_valid(plan_all_arm_valid),
      .plan_all_arm      (plan_all_arm),
      .demap_out_valid   (demap_out_valid),
      .demap_out_llr     (demap_out_llr),
      .demap_report_valid(demap_report_valid),
      .demap_report_end  (demap_report_end)
  );

  // SOFT-BIT BUFFER AND RECORDS
  jh_out u_out (
      .clk                  (clk),
      .rst_n                (sys_rst_n),
      .dp_rst_n             (dp_rst_n),
      .dp_hold              (dp_hold),
      .plan_all_arm_valid   (plan_all_arm_valid),
      .plan_all_arm         (plan_all_arm),
      .sob_all_outcome_valid(sob_all_outcome_valid),
      .sob_all_outcome      (sob_all_outcome),
      .demap_out_valid      (demap_out_valid),
      .demap_out_llr        (demap_out_llr),
      .out_report_valid     (out_report_valid),
      .out_report_reserve   (out_report_reserve),
      .out_host_status      (out_host_status),
      .m_axis_llr_tvalid    (m_axis_llr_tvalid),
      .m_axis_llr_tready    (m_axis_llr_tready),
      .m_axis_llr_tdata     (m_axis_llr_tdata),
      .m_axis_llr_tkeep     (m_axis_llr_tkeep),
      .m_axis_llr_tlast     (m_axis_llr_tlast),
      .m_axis_llr_tuser     (m_axis_llr_tuser)
  );

  jh_report #(
      .NUM_CONTEXTS(CONTEXTS)
  ) u_report (
      .clk                    (clk),
      .rst_n                  (sys_rst_n),
      .host_report_dp_reset   (host_all_dp_reset),
      .dp_hold                (dp_hold),
      .plan_report_sched_valid(plan_report_sched_valid),
      .plan_report_sched      (plan_report_sched),
      .plan_all_tick          (plan_all_tick),
      .sob_all_outcome_valid  (sob_all_outcome_valid),
      .sob_all_outcome        (sob_all_outcome),
      .acq_all_valid          (acq_all_valid),
      .acq_all_result         (acq_all_result),
      .loops_report_valid     (loops_report_valid),
      .loops_report_end       (loops_report_end),
      .demap_report_valid     (demap_report_valid),
      .demap_report_end       (demap_report_end),
      .out_report_valid       (out_report_valid),
      .out_report_reserve     (out_report_reserve),
      .plan_all_release_valid (plan_all_release_valid),
      .plan_all_release_ctx   (plan_all_release_ctx),
      .report_plan_slot_valid (report_plan_slot_valid),
      .report_host_status     (report_host_status),
      .m_axis_rec_tvalid      (m_axis_rec_tvalid),
      .m_axis_rec_tready      (m_axis_rec_tready),
      .m_axis_rec_tdata       (m_axis_rec_tdata),
      .m_axis_rec_tlast       (m_axis_rec_tlast)
  );

endmodule
