// Top-level testbench of the hub build, driven by one case folder.
module jh_tb;
  import jh_pkg::*;
  import jh_tb_pkg::*;
  import jh_tb_expect_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int SETTLE_CYCLES = 8;  // from reset release to case cycle 0
  localparam longint CASE_ORIGIN = RESET_CYCLES + SETTLE_CYCLES;
  localparam int AXIL_TIMEOUT = 4096;  // cycles one host action may take
  localparam int EXACT_WRITE_RESPONSE = 2;  // cycles from an exact write's address and data to its response
  localparam int STROBE_MARGIN = 64;  // cycles a host action may still take at a later strobe
  localparam int GAIN_LINE = 64;
  localparam int GAIN_WORDS = 1 << GAIN_W;
  localparam int ADC_MAX = (1 << (ADC_W - 1)) - 1;
  localparam logic [AXIL_ADDR_W-1:0] ID_ADDR = 'h0000;
  localparam logic [AXIL_ADDR_W-1:0] AMP_LATENCY_ADDR = 'h004C;
  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h4A48_0001;
  localparam int AMP_LATENCY_RESET = 4;
  localparam logic [AXIL_ADDR_W-1:0] CTRL_ADDR = 'h0004;
  localparam logic [AXIL_ADDR_W-1:0] IRQ_ENABLE_ADDR = 'h0014;
  localparam logic [AXIL_ADDR_W-1:0] GAIN_MANUAL_ADDR = 'h0040;
  localparam int AGC_ENABLE_BIT = 1;
  localparam logic [AXIL_ADDR_W-1:0] TIME_LO_ADDR = 'h0020;
  localparam logic [AXIL_ADDR_W-1:0] TIME_HI_ADDR = 'h0024;
  localparam logic [AXIL_ADDR_W-1:0] STROBE_TIME_LO_ADDR = 'h0028;
  localparam logic [AXIL_ADDR_W-1:0] STROBE_TIME_HI_ADDR = 'h002C;
  localparam int TIME_IN_FORCE = 3;  // cycles from the TIME_HI write to the new offset in force
  localparam int SETTLE_AFTER_WRITE = 16;  // cycles a register write may take to reach a port

  // CLOCK AND PORTS
  logic clk = 1'b0;
  always #1.5ns clk = !clk;

  logic rst_n = 1'b1;

  // Reset is asserted with an edge before the first clock so that every asynchronous reset acts
  initial #0.5ns rst_n = 1'b0;

  jh_adc_pair_t adc_pair;
  logic frame_strobe = 1'b0;
  logic [GAIN_W-1:0] amp_gain;

  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  logic m_axis_llr_tvalid;
  logic m_axis_llr_tready = 1'b0;
  logic [AXIS_W-1:0] m_axis_llr_tdata;
  logic [AXIS_KEEP_W-1:0] m_axis_llr_tkeep;
  logic m_axis_llr_tlast;
  logic m_axis_llr_tuser;

  logic m_axis_rec_tvalid;
  logic m_axis_rec_tready = 1'b0;
  logic [AXIS_W-1:0] m_axis_rec_tdata;
  logic m_axis_rec_tlast;

  // DEVICE UNDER TEST
  jh_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_pair         (adc_pair),
      .frame_strobe     (frame_strobe),
      .amp_gain         (amp_gain),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (irq),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_rec_tvalid(m_axis_rec_tvalid),
      .m_axis_rec_tready(m_axis_rec_tready),
      .m_axis_rec_tdata (m_axis_rec_tdata),
      .m_axis_rec_tlast (m_axis_rec_tlast)
  );

  // PROTOCOL CHECKERS
  jh_tb_axil_checker u_axil_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  jh_tb_axis_checker #(
      .NAME   ("soft-bit stream"),
      .PACKETS(1'b1)
  ) u_llr_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata (m_axis_llr_tdata),
      .tkeep (m_axis_llr_tkeep),
      .tlast (m_axis_llr_tlast),
      .tuser (m_axis_llr_tuser)
  );

  jh_tb_axis_checker #(
      .NAME   ("record stream"),
      .PACKETS(1'b0)
  ) u_rec_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_rec_tvalid),
      .tready(m_axis_rec_tready),
      .tdata (m_axis_rec_tdata),
      .tkeep ('1),
      .tlast (m_axis_rec_tlast),
      .tuser (1'b0)
  );

  // UNIT PROBES
  // The cover points inside the units read the units' own signals by hierarchical name, so the
  // RTL carries no cover logic. The slicer is taken in its stage (5), the carrier and gain
  // errors where the loop update takes them (7), and only on symbols that update the loops.
  logic probe_arm_valid;
  logic [CTX_W-1:0] probe_arm_ctx;
  jh_mod_e probe_arm_modulation;
  logic [NUM_PIPES-1:0] probe_slicer_valid;
  jh_mod_e [NUM_PIPES-1:0] probe_slicer_modulation;
  logic [NUM_PIPES-1:0] probe_error_valid;
  jh_mod_e [NUM_PIPES-1:0] probe_error_modulation;
  logic [NUM_PIPES-1:0] probe_carrier_error_nonzero;
  logic [NUM_PIPES-1:0] probe_gain_error_nonzero;
  logic [NUM_LANES-1:0] probe_demap_valid;
  jh_mod_e [NUM_LANES-1:0] probe_demap_modulation;
  logic [NUM_LANES-1:0] probe_esn0_valid;
  logic [NUM_LANES-1:0][CTX_W-1:0] probe_esn0_ctx;
  logic [NUM_LANES-1:0] probe_pack_valid;
  logic [NUM_LANES-1:0][2:0] probe_pack_count;
  logic [NUM_LANES-1:0] probe_pack_full;
  logic [NUM_LANES-1:0] probe_pack_split;
  logic probe_reserve_valid;
  logic [CTX_W-1:0] probe_reserve_ctx;
  logic probe_reserve_dropped;
  logic probe_tbg_payload;
  jh_mod_e probe_tbg_modulation;

`ifndef JH_TB_NETLIST
  localparam bit UNIT_PROBES = 1'b1;
  localparam int SLICER_STAGE = 5;
  localparam int ERROR_STAGE = 7;

  assign probe_arm_valid = u_dut.plan_all_arm_valid;
  assign probe_arm_ctx = u_dut.plan_all_arm.ctx;
  assign probe_arm_modulation = u_dut.plan_all_arm.entry.modulation;
  assign probe_reserve_valid = u_dut.out_report_valid;
  assign probe_reserve_ctx = u_dut.out_report_reserve.ctx;
  assign probe_reserve_dropped = u_dut.out_report_reserve.dropped;
  assign probe_tbg_payload = u_dut.u_tbg.symbols_advance && u_dut.u_tbg.symbols_valid &&
      !u_dut.u_tbg.symbols_preamble;
  assign probe_tbg_modulation = u_dut.u_tbg.host_tbg_burst.modulation;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_probe_pipe
    assign probe_slicer_valid[p] = u_dut.u_loops.g_pipe[p].u_engine.valid_q[SLICER_STAGE] &&
        u_dut.u_loops.g_pipe[p].u_engine.tag_q[SLICER_STAGE].update &&
        !u_dut.u_loops.g_pipe[p].u_engine.tag_q[SLICER_STAGE].pad;
    assign probe_slicer_modulation[p] =
        u_dut.u_loops.g_pipe[p].u_engine.tag_q[SLICER_STAGE].modulation;
    assign probe_error_valid[p] = u_dut.u_loops.g_pipe[p].u_engine.valid_q[ERROR_STAGE] &&
        u_dut.u_loops.g_pipe[p].u_engine.tag_q[ERROR_STAGE].update &&
        !u_dut.u_loops.g_pipe[p].u_engine.tag_q[ERROR_STAGE].pad;
    assign probe_error_modulation[p] =
        u_dut.u_loops.g_pipe[p].u_engine.tag_q[ERROR_STAGE].modulation;
    assign probe_carrier_error_nonzero[p] =
        u_dut.u_loops.g_pipe[p].u_engine.detect_update_error_s7.costas != '0;
    assign probe_gain_error_nonzero[p] =
        u_dut.u_loops.g_pipe[p].u_engine.detect_update_error_s7.amplitude != '0;
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_probe_lane
    assign probe_demap_valid[l] = u_dut.u_demap.g_lane[l].u_lane.s1_valid_q;
    assign probe_demap_modulation[l] = u_dut.u_demap.g_lane[l].u_lane.s1_modulation_q;
    assign probe_esn0_valid[l] = u_dut.demap_report_valid[l];
    assign probe_esn0_ctx[l] = u_dut.demap_report_end[l].ctx;
    assign probe_pack_valid[l] = u_dut.u_out.u_lanes.g_pack[l].u_pack.group_valid_q;
    assign probe_pack_count[l] = u_dut.u_out.u_lanes.g_pack[l].u_pack.group_q.count;
    assign probe_pack_full[l] = u_dut.u_out.u_lanes.g_pack[l].u_pack.full_word;
    assign probe_pack_split[l] = u_dut.u_out.u_lanes.g_pack[l].u_pack.total > 5'(LLR_PER_BEAT);
  end
`else
  localparam bit UNIT_PROBES = 1'b0;

  assign probe_arm_valid = 1'b0;
  assign probe_arm_ctx = '0;
  assign probe_arm_modulation = MOD_QPSK;
  assign probe_slicer_valid = '0;
  assign probe_slicer_modulation = '0;
  assign probe_error_valid = '0;
  assign probe_error_modulation = '0;
  assign probe_carrier_error_nonzero = '0;
  assign probe_gain_error_nonzero = '0;
  assign probe_demap_valid = '0;
  assign probe_demap_modulation = '0;
  assign probe_esn0_valid = '0;
  assign probe_esn0_ctx = '0;
  assign probe_pack_valid = '0;
  assign probe_pack_count = '0;
  assign probe_pack_full = '0;
  assign probe_pack_split = '0;
  assign probe_reserve_valid = 1'b0;
  assign probe_reserve_ctx = '0;
  assign probe_reserve_dropped = 1'b0;
  assign probe_tbg_payload = 1'b0;
  assign probe_tbg_modulation = MOD_QPSK;
`endif

  // COVER POINTS
  jh_tb_cover #(
      .UNIT_PROBES(UNIT_PROBES)
  ) u_cover (
      .clk                  (clk),
      .rst_n                (rst_n),
      .frame_strobe         (frame_strobe),
      .amp_gain             (amp_gain),
      .irq                  (irq),
      .awvalid              (s_axil_awvalid),
      .awready              (s_axil_awready),
      .wvalid               (s_axil_wvalid),
      .wready               (s_axil_wready),
      .bvalid               (s_axil_bvalid),
      .bready               (s_axil_bready),
      .bresp                (s_axil_bresp),
      .arvalid              (s_axil_arvalid),
      .arready              (s_axil_arready),
      .rvalid               (s_axil_rvalid),
      .rready               (s_axil_rready),
      .rresp                (s_axil_rresp),
      .llr_tvalid           (m_axis_llr_tvalid),
      .llr_tready           (m_axis_llr_tready),
      .llr_tdata            (m_axis_llr_tdata),
      .llr_tkeep            (m_axis_llr_tkeep),
      .llr_tlast            (m_axis_llr_tlast),
      .llr_tuser            (m_axis_llr_tuser),
      .rec_tvalid           (m_axis_rec_tvalid),
      .rec_tready           (m_axis_rec_tready),
      .rec_tdata            (m_axis_rec_tdata),
      .arm_valid            (probe_arm_valid),
      .arm_ctx              (probe_arm_ctx),
      .arm_modulation       (probe_arm_modulation),
      .slicer_valid         (probe_slicer_valid),
      .slicer_modulation    (probe_slicer_modulation),
      .error_valid          (probe_error_valid),
      .error_modulation     (probe_error_modulation),
      .carrier_error_nonzero(probe_carrier_error_nonzero),
      .gain_error_nonzero   (probe_gain_error_nonzero),
      .demap_valid          (probe_demap_valid),
      .demap_modulation     (probe_demap_modulation),
      .esn0_valid           (probe_esn0_valid),
      .esn0_ctx             (probe_esn0_ctx),
      .pack_valid           (probe_pack_valid),
      .pack_count           (probe_pack_count),
      .pack_full            (probe_pack_full),
      .pack_split           (probe_pack_split),
      .reserve_valid        (probe_reserve_valid),
      .reserve_ctx          (probe_reserve_ctx),
      .reserve_dropped      (probe_reserve_dropped),
      .tbg_payload          (probe_tbg_payload),
      .tbg_modulation       (probe_tbg_modulation)
  );

  // AMPLIFIER MODEL
  // Case samples are at the amplifier input, scaled by the gain word of AMP_LATENCY cycles ago.
  // adc_wide.hex, where a case has it, gives the input in 1/256 ADC steps over 32 bits a rail.
  localparam int WIDE_W = 32;
  localparam int WIDE_FRAC = 8;
  logic [WIDE_W*4-1:0] adc_input_q = '0;
  logic [GAIN_W-1:0] gain_line_q[GAIN_LINE];
  logic [5:0] amp_latency_q = AMP_LATENCY_RESET;
  logic [GAIN_W-1:0] gain_applied;
  real gain_factor[GAIN_WORDS];
  int amp_clipped;  // rails clipped in this cycle

  initial begin
    for (int g = 0; g < GAIN_WORDS; g++) gain_factor[g] = 10.0 ** ((real'(g) - 512.0) / 320.0);
    foreach (gain_line_q[i]) gain_line_q[i] = GAIN_W'(GAIN_UNITY);
  end

  function automatic longint amplify(logic [WIDE_W-1:0] sample, real factor);
    real scaled = real'($signed(sample)) / real'(1 << WIDE_FRAC) * factor;
    if (scaled >= 0.0) return longint'($floor(scaled + 0.5));
    return -longint'($floor(0.5 - scaled));
  endfunction

  always_comb begin
    longint rounded;
    gain_applied = (amp_latency_q == 0) ? amp_gain : gain_line_q[amp_latency_q-1];
    if ($isunknown(gain_applied)) gain_applied = GAIN_W'(GAIN_UNITY);
    amp_clipped = 0;
    for (int i = 0; i < 4; i++) begin
      rounded = amplify(adc_input_q[WIDE_W*i+:WIDE_W], gain_factor[gain_applied]);
      if (rounded > ADC_MAX || rounded < -ADC_MAX - 1) amp_clipped++;
      if (rounded > ADC_MAX) rounded = ADC_MAX;
      if (rounded < -ADC_MAX - 1) rounded = -ADC_MAX - 1;
      adc_pair[ADC_W*i+:ADC_W] = ADC_W'(rounded);
    end
  end

  // TESTBENCH STATE
  jh_tb_case settings;
  jh_tb_scoreboard scoreboard;
  jh_tb_random axil_random;
  jh_tb_sink llr_sink;
  jh_tb_sink rec_sink;
  host_action_t axil_actions[$];
  host_action_t strobes[$];
  host_action_t resets[$];
  longint reset_release = RESET_CYCLES;  // first testbench cycle with rst_n high again
  event reset_assert;
  int adc_fd = 0;
  bit adc_wide = 1'b0;
  jh_tb_expect port_expect;
  longint adc_lines = 0;
  bit ready_to_run = 1'b0;
  longint tb_cycle = -1;  // cycle now being driven, counted from the first clock edge
  longint probe_cycle = -1;  // case cycle whose outputs the probes see at this edge

  // Host master state
  bit axil_busy = 1'b0;
  host_action_t axil_now;
  longint axil_start = 0;
  longint aw_cycle = 0;
  longint w_cycle = 0;
  bit aw_done = 1'b0;
  bit w_done = 1'b0;
  bit addr_done = 1'b0;
  longint b_first = -1;  // cycle the write response was first presented
  longint ar_cycle = -1;  // cycle the read address was accepted
  longint r_first = -1;  // cycle the read data was first presented
  int host_done_line = 0;  // last host.txt line whose action has completed

  // A meet: a read and a write of one address presented together, behind a held read if asked
  bit meet_lead_addr = 1'b0;  // the held read's address is taken
  longint meet_lead_cycle = -1;
  bit meet_lead_resp = 1'b0;  // the held read's response is taken
  bit meet_read_addr = 1'b0;
  longint meet_read_cycle = -1;
  logic [AXIL_DATA_W-1:0] meet_read_expect = '0;
  bit meet_read_resp = 1'b0;
  longint meet_write_cycle = -1;  // cycle in which the later of address and data was taken
  bit meet_write_resp = 1'b0;

  // Host time as the testbench works it out from its own TIME_HI writes
  logic [AXIL_DATA_W-1:0] time_lo_written = '0;
  logic [TICK_W-1:0] time_set_value = '0;
  longint time_set_cycle = -1;  // cycle in which host time read time_set_value
  logic [15:0] time_hi_latched = '0;
  bit time_hi_known = 1'b0;
  logic [TICK_W-1:0] strobe_host_time = '0;
  bit strobe_time_known = 1'b0;

  // Loads the case and queues the host actions
  function automatic bit setup();
    string folder;
    host_action_t actions[$];
    string sink_text;
    bit ok;

    if (!$value$plusargs("case=%s", folder)) begin
      tb_fail("no +case=<folder> given");
      return 1'b0;
    end
    settings = new(folder);
    ok = settings.load();

    // Backpressure variants override the sinks of the case
    if ($value$plusargs("sink=%s", sink_text)) begin
      if (!parse_sink(sink_text, settings.sink)) tb_fail({"unknown +sink=", sink_text});
    end
    if ($value$plusargs("rec_sink=%s", sink_text)) begin
      if (!parse_sink(sink_text, settings.rec_sink)) tb_fail({"unknown +rec_sink=", sink_text});
    end
    scoreboard = new(settings);
    ok &= scoreboard.load();
    scoreboard.open_outputs("records_out.txt", "packets_out.txt");
    ok &= load_host(folder, actions);
    adc_fd   = $fopen({folder, "/adc_wide.hex"}, "r");
    adc_wide = adc_fd != 0;
    if (!adc_wide) adc_fd = $fopen({folder, "/adc.hex"}, "r");
    if (adc_fd == 0) begin
      tb_fail({"cannot open ", folder, "/adc.hex"});
      ok = 1'b0;
    end
    port_expect = new();
    ok &= port_expect.load(folder);
    if (!ok) return 1'b0;

    // The first read is presented as the reset releases and must wait out the release
    axil_actions.push_back(id_read(-SETTLE_CYCLES));
    foreach (actions[i]) begin
      if (actions[i].kind == HOST_STROBE) strobes.push_back(actions[i]);
      else if (actions[i].kind == HOST_RESET) resets.push_back(actions[i]);
      else axil_actions.push_back(actions[i]);
    end

    axil_random = new(settings.seed * 3 + 1);
    llr_sink = new(settings.sink, settings.seed * 5 + 2);
    rec_sink = new(settings.rec_sink, settings.seed * 7 + 3);
    $display("case %s: %0d cycles, %0d host actions, %0d strobes, seed %0d", folder,
             settings.cycles, axil_actions.size() - 1, strobes.size(), settings.seed);
    return 1'b1;
  endfunction

  initial begin
    if (setup()) begin
      ready_to_run = 1'b1;
    end else begin
      $display("TEST FAILED: the case could not be loaded");
      $finish;
    end
  end

  // HOST MASTER
  function automatic void host_sample(longint now);
    if (!axil_busy) return;
    if (axil_now.kind == HOST_MEET) begin
      meet_sample(now);
      return;
    end
    if (axil_now.exact && now == axil_start) exact_check(now);
    if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
    if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
    if (s_axil_arvalid && s_axil_arready) begin
      addr_done = 1'b1;
      ar_cycle  = now;
    end
    if (axil_now.kind == HOST_WRITE && s_axil_bvalid && b_first < 0) begin
      b_first = now;
      // The cases place an exact write's effect at the cycle after the write's own cycle, which
      // is the cycle before its response is first presented.
      if (axil_now.exact && now != axil_start + EXACT_WRITE_RESPONSE)
        tb_fail($sformatf(
                "host.txt line %0d: write response first presented in cycle %0d, expected %0d",
                axil_now.line,
                now,
                axil_start + EXACT_WRITE_RESPONSE
                ));
    end
    if (axil_now.kind == HOST_READ && s_axil_rvalid && r_first < 0) r_first = now;

    if (axil_now.kind == HOST_WRITE && s_axil_bvalid && s_axil_bready) begin
      if (!(aw_done && w_done))
        tb_fail($sformatf("host.txt line %0d: write response before address and data", axil_now.line
                ));
      if (axil_now.resp_given && s_axil_bresp != axil_now.resp)
        tb_fail($sformatf(
                "host.txt line %0d: write 0x%05h answered %0d, expected %0d",
                axil_now.line,
                axil_now.addr,
                s_axil_bresp,
                axil_now.resp
                ));
      if (s_axil_bresp == 2'b00) begin
        register_written(now, axil_now.addr, axil_now.data);
        time_written(axil_now.addr, axil_now.data);
        scoreboard.plan.write(now, axil_now.addr, axil_now.data);
      end
      axil_busy = 1'b0;
      host_done_line = axil_now.line;
    end
    if (axil_now.kind == HOST_READ && s_axil_rvalid && s_axil_rready) begin
      if (axil_now.time_window) time_read(now, s_axil_rdata);
      else if ((s_axil_rdata & axil_now.mask) !== (axil_now.data & axil_now.mask))
        tb_fail($sformatf(
                "host.txt line %0d: read 0x%05h returned 0x%08h, expected 0x%08h in bits 0x%08h",
                axil_now.line,
                axil_now.addr,
                s_axil_rdata,
                axil_now.data,
                axil_now.mask
                ));
      if (axil_now.resp_given && s_axil_rresp != axil_now.resp)
        tb_fail($sformatf(
                "host.txt line %0d: read 0x%05h answered %0d, expected %0d",
                axil_now.line,
                axil_now.addr,
                s_axil_rresp,
                axil_now.resp
                ));
      axil_busy = 1'b0;
      host_done_line = axil_now.line;
    end
    if (axil_busy && now - axil_start > AXIL_TIMEOUT) begin
      tb_fail($sformatf(
              "host.txt line %0d: no response after %0d cycles", axil_now.line, AXIL_TIMEOUT));
      axil_busy = 1'b0;
    end
  endfunction

  // An exact action must start in its own cycle and have its address and data taken there
  function automatic void exact_check(longint now);
    bit taken;
    if (axil_start != axil_now.cycle)
      tb_fail($sformatf(
              "host.txt line %0d: started in cycle %0d, after the cycle it is due",
              axil_now.line,
              axil_start
              ));
    if (axil_now.kind == HOST_WRITE)
      taken = s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready;
    else taken = s_axil_arvalid && s_axil_arready;
    if (!taken)
      tb_fail($sformatf(
              "host.txt line %0d: 0x%05h not taken in cycle %0d", axil_now.line, axil_now.addr, now
              ));
  endfunction

  // The read of a meet expects the value before the write unless the write was wholly taken in an
  // earlier cycle than the read's address.
  function automatic void meet_sample(longint now);
    bit write_before = aw_done && w_done;
    if (s_axil_arvalid && s_axil_arready) begin
      if (axil_now.hold != 0 && !meet_lead_addr) begin
        meet_lead_addr  = 1'b1;
        meet_lead_cycle = now;
      end else begin
        meet_read_addr   = 1'b1;
        meet_read_cycle  = now;
        meet_read_expect = write_before ? axil_now.data_new : axil_now.data;
      end
    end
    if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
    if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
    if (!write_before && aw_done && w_done) meet_write_cycle = now;

    if (s_axil_rvalid && s_axil_rready) begin
      bit lead = axil_now.hold != 0 && !meet_lead_resp;
      logic [AXIL_DATA_W-1:0] expected = lead ? axil_now.data : meet_read_expect;
      $display(
          "cycle %0d: meet read of 0x%05h (%s, address cycle %0d, write cycle %0d) returned 0x%08h",
          now, axil_now.addr, string'(lead ? "held" : "paired"),
          lead ? meet_lead_cycle : meet_read_cycle, meet_write_cycle, s_axil_rdata);
      if (!lead && !meet_read_addr)
        tb_fail($sformatf("host.txt line %0d: read response before its address", axil_now.line));
      if (s_axil_rdata !== expected || s_axil_rresp != 2'b00)
        tb_fail($sformatf(
                "host.txt line %0d: %s read 0x%05h returned 0x%08h (%0d), expected 0x%08h (0)",
                axil_now.line,
                string'(lead ? "held" : "paired"),
                axil_now.addr,
                s_axil_rdata,
                s_axil_rresp,
                expected
                ));
      if (lead) meet_lead_resp = 1'b1;
      else meet_read_resp = 1'b1;
    end

    if (s_axil_bvalid && s_axil_bready) begin
      if (s_axil_bresp != 2'b00)
        tb_fail($sformatf(
                "host.txt line %0d: meet write 0x%05h answered %0d",
                axil_now.line,
                axil_now.addr,
                s_axil_bresp
                ));
      else begin
        register_written(now, axil_now.addr, axil_now.data_new);
        time_written(axil_now.addr, axil_now.data_new);
        scoreboard.plan.write(now, axil_now.addr, axil_now.data_new);
      end
      meet_write_resp = 1'b1;
    end

    if (meet_read_resp && meet_write_resp && (axil_now.hold == 0 || meet_lead_resp)) begin
      axil_busy = 1'b0;
      host_done_line = axil_now.line;
    end else if (now - axil_start > AXIL_TIMEOUT) begin
      tb_fail($sformatf(
              "host.txt line %0d: no response after %0d cycles", axil_now.line, AXIL_TIMEOUT));
      axil_busy = 1'b0;
    end
  endfunction

  // The held read's address goes first, and its rready stays low for hold cycles after the address
  // is taken. The paired read and write are presented together half way through that wait.
  function automatic void meet_drive(longint now);
    bit paired = axil_now.hold == 0 || (meet_lead_addr && now > meet_lead_cycle + axil_now.hold / 2);
    bit lead_waiting = axil_now.hold != 0 && !meet_lead_resp;
    s_axil_arvalid <= paired ? !meet_read_addr : !meet_lead_addr;
    s_axil_araddr  <= axil_now.addr;
    s_axil_awvalid <= paired && !aw_done;
    s_axil_awaddr  <= axil_now.addr;
    s_axil_wvalid  <= paired && !w_done;
    s_axil_wdata   <= axil_now.data_new;
    s_axil_wstrb   <= '1;
    s_axil_bready  <= aw_done && w_done;
    s_axil_rready  <= lead_waiting ? meet_lead_addr && now > meet_lead_cycle + axil_now.hold : 1'b1;
  endfunction

  // Register copies behind the port checks
  logic [AXIL_DATA_W-1:0] ctrl_copy = '0;
  logic [AXIL_DATA_W-1:0] irq_enable_copy = '0;
  logic [GAIN_W-1:0] gain_manual_copy = GAIN_W'(GAIN_UNITY);
  longint last_port_write = 0;
  bit irq_reported = 1'b0;  // each port check reports its first failure only
  bit gain_reported = 1'b0;

  function automatic void register_written(longint now, logic [AXIL_ADDR_W-1:0] addr,
                                           logic [AXIL_DATA_W-1:0] data);
    case (addr)
      AMP_LATENCY_ADDR: amp_latency_q <= data[5:0];
      CTRL_ADDR: begin
        ctrl_copy = data;
        $display("cycle %0d: CTRL set to 0x%0h with a soft-bit packet %s", now, data,
                 string'(scoreboard.in_packet ? "under way" : "not under way"));
      end
      IRQ_ENABLE_ADDR: irq_enable_copy = data;
      GAIN_MANUAL_ADDR: gain_manual_copy = data[GAIN_W-1:0];
      default: return;
    endcase
    last_port_write = now;
  endfunction

  // HOST TIME
  // A TIME_HI write sets host time to the written value in the cycle before its response is
  // first presented, and host time advances by two ticks a cycle from there.
  function automatic void time_written(logic [AXIL_ADDR_W-1:0] addr, logic [AXIL_DATA_W-1:0] data);
    if (addr == TIME_LO_ADDR) time_lo_written = data;
    if (addr == TIME_HI_ADDR) begin
      time_set_value = {data[15:0], time_lo_written};
      time_set_cycle = b_first - 1;
    end
  endfunction

  function automatic logic [TICK_W-1:0] host_time_at(longint cycle);
    return time_set_value + TICK_W'(2 * (cycle - time_set_cycle));
  endfunction

  // A read samples host time in some cycle from its address handshake to its data, so TIME_LO
  // must be host time of one of those cycles, and TIME_HI the upper bits of that same time.
  function automatic void time_read(longint now, logic [AXIL_DATA_W-1:0] data);
    logic [TICK_W-1:0] earliest;
    logic [TICK_W-1:0] latest;
    logic [TICK_W-1:0] sampled;
    logic [AXIL_DATA_W-1:0] step;
    string where;
    where = $sformatf("host.txt line %0d: read 0x%05h", axil_now.line, axil_now.addr);
    if (s_axil_rresp != 2'b00) tb_fail($sformatf("%s answered %0d", where, s_axil_rresp));
    case (axil_now.addr)
      TIME_LO_ADDR: begin
        if (time_set_cycle < 0 || ar_cycle < time_set_cycle + TIME_IN_FORCE - 1) begin
          tb_fail($sformatf("%s: no TIME_HI write in force before it", where));
          return;
        end
        earliest = host_time_at(ar_cycle);
        latest = host_time_at(r_first);
        step = data - earliest[AXIL_DATA_W-1:0];
        if (step[0] || longint'(step) > 2 * (r_first - ar_cycle)) begin
          tb_fail($sformatf(
                  "%s returned 0x%08h, expected host time 0x%012h to 0x%012h of cycles %0d to %0d",
                  where,
                  data,
                  earliest,
                  latest,
                  ar_cycle,
                  r_first
                  ));
          time_hi_known = 1'b0;
          return;
        end
        sampled = earliest + TICK_W'(step);
        time_hi_latched = sampled[TICK_W-1:AXIL_DATA_W];
        time_hi_known = 1'b1;
        $display("cycle %0d: TIME_LO 0x%08h, host time 0x%012h of cycle %0d, window %0d to %0d",
                 now, data, sampled, ar_cycle + longint'(step) / 2, ar_cycle, r_first);
      end
      TIME_HI_ADDR: begin
        if (!time_hi_known) tb_fail($sformatf("%s: no TIME_LO read checked before it", where));
        else if (data !== AXIL_DATA_W'(time_hi_latched))
          tb_fail($sformatf("%s returned 0x%08h, expected 0x%04h", where, data, time_hi_latched));
      end
      STROBE_TIME_LO_ADDR, STROBE_TIME_HI_ADDR: begin
        logic [AXIL_DATA_W-1:0] expected;
        expected = (axil_now.addr == STROBE_TIME_LO_ADDR) ? strobe_host_time[AXIL_DATA_W-1:0] :
            AXIL_DATA_W'(strobe_host_time[TICK_W-1:AXIL_DATA_W]);
        if (!strobe_time_known)
          tb_fail($sformatf("%s: the last strobe came before any offset was in force", where));
        else if (data !== expected)
          tb_fail($sformatf("%s returned 0x%08h, expected 0x%08h", where, data, expected));
      end
      default: tb_fail($sformatf("%s: expect_time of an address that holds no host time", where));
    endcase
  endfunction

  function automatic void registers_reset();
    amp_latency_q <= AMP_LATENCY_RESET;
    ctrl_copy = '0;
    irq_enable_copy = '0;
    gain_manual_copy = GAIN_W'(GAIN_UNITY);
    time_lo_written = '0;
    time_set_cycle = -1;
    time_hi_known = 1'b0;
    strobe_time_known = 1'b0;
  endfunction

  // With every interrupt disabled irq stays low, and with the AGC off the gain word is GAIN_MANUAL
  function automatic void port_check(longint now);
    if (now - last_port_write <= SETTLE_AFTER_WRITE || tb_cycle < reset_release + SETTLE_AFTER_WRITE)
      return;
    if (irq_enable_copy == 0 && irq !== 1'b0 && !irq_reported) begin
      irq_reported = 1'b1;
      tb_fail($sformatf("cycle %0d: irq is %b with IRQ_ENABLE zero", now, irq));
    end
    if (!ctrl_copy[AGC_ENABLE_BIT] && amp_gain !== gain_manual_copy && !gain_reported) begin
      gain_reported = 1'b1;
      tb_fail($sformatf(
              "cycle %0d: amp_gain %0d with the AGC off and GAIN_MANUAL %0d",
              now,
              amp_gain,
              gain_manual_copy
              ));
    end
  endfunction

  // Drives the host port for case cycle now
  function automatic void host_drive(longint now);
    if (!axil_busy && axil_actions.size() != 0 && axil_actions[0].cycle <= now) begin
      axil_now = axil_actions.pop_front();
      axil_busy = 1'b1;
      axil_start = now;
      aw_done = 1'b0;
      w_done = 1'b0;
      addr_done = 1'b0;
      b_first = -1;
      ar_cycle = -1;
      r_first = -1;
      aw_cycle = now;
      w_cycle = now;
      if (axil_random.chance(50)) aw_cycle += axil_random.range(0, 2);
      else w_cycle += axil_random.range(0, 2);
      if (axil_now.exact || axil_now.kind == HOST_MEET) begin
        aw_cycle = now;
        w_cycle  = now;
      end
      meet_lead_addr   = 1'b0;
      meet_lead_cycle  = -1;
      meet_lead_resp   = 1'b0;
      meet_read_addr   = 1'b0;
      meet_read_cycle  = -1;
      meet_read_resp   = 1'b0;
      meet_write_cycle = -1;
      meet_write_resp  = 1'b0;
    end

    if (axil_busy && axil_now.kind == HOST_WRITE) begin
      s_axil_awvalid <= !aw_done && now >= aw_cycle;
      s_axil_awaddr  <= axil_now.addr;
      s_axil_wvalid  <= !w_done && now >= w_cycle;
      s_axil_wdata   <= axil_now.data;
      s_axil_wstrb   <= '1;
      s_axil_bready  <= aw_done && w_done && axil_random.chance(70);
    end else begin
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      s_axil_bready  <= 1'b0;
    end

    if (axil_busy && axil_now.kind == HOST_READ) begin
      s_axil_arvalid <= !addr_done;
      s_axil_araddr  <= axil_now.addr;
      s_axil_rready  <= addr_done && axil_random.chance(70);
    end else begin
      s_axil_arvalid <= 1'b0;
      s_axil_rready  <= 1'b0;
    end

    if (axil_busy && axil_now.kind == HOST_MEET) meet_drive(now);
  endfunction

  function automatic void host_idle();
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b0;
  endfunction

  // HARDWARE RESET IN A CASE
  // The reset is asserted away from the clock edge and released on one, as the block expects.
  always @(reset_assert) begin
    #0.7ns;
    rst_n = 1'b0;
  end

  function automatic host_action_t id_read(longint cycle);
    host_action_t read;
    read.cycle = cycle;
    read.kind = HOST_READ;
    read.addr = ID_ADDR;
    read.data = ID_VALUE;
    read.resp_given = 1'b1;
    read.resp = 2'b00;
    read.time_window = 1'b0;
    read.exact = 1'b0;
    read.data_new = '0;
    read.mask = '1;
    read.hold = 0;
    read.line = 0;
    return read;
  endfunction

  function automatic void reset_drive(longint now);
    host_action_t reset;
    if (resets.size() == 0 || resets[0].cycle > now) return;
    reset = resets.pop_front();
    if (reset.cycle < now)
      tb_fail($sformatf("host.txt line %0d: reset cycle %0d already passed", reset.line, reset.cycle
              ));
    ->reset_assert;
    reset_release = tb_cycle + reset.data;
    if (axil_busy)
      $display("cycle %0d: host action of line %0d abandoned by the reset", now, axil_now.line);
    axil_busy = 1'b0;
    axil_actions.push_front(id_read(reset_release - CASE_ORIGIN));
    registers_reset();
    last_port_write = now;
    scoreboard.plan.reset();
    scoreboard.hard_reset(now);
  endfunction

  // STROBES
  function automatic void strobe_drive(longint now);
    bit pulse = 1'b0;
    int late_line;
    while (strobes.size() != 0 && strobes[0].cycle <= now) begin
      host_action_t strobe = strobes.pop_front();
      if (strobe.cycle < now)
        tb_fail($sformatf(
                "host.txt line %0d: strobe cycle %0d already passed", strobe.line, strobe.cycle));
      // Actions listed before the strobe and due well ahead of it must have reached the block
      late_line = -1;
      if (axil_busy && axil_now.line < strobe.line && axil_now.cycle <= now - STROBE_MARGIN)
        late_line = axil_now.line;
      foreach (axil_actions[i])
      if (late_line < 0 && axil_actions[i].line < strobe.line &&
            axil_actions[i].cycle <= now - STROBE_MARGIN)
        late_line = axil_actions[i].line;
      if (late_line >= 0)
        tb_fail($sformatf(
                "host.txt line %0d: not done by the strobe of line %0d in cycle %0d",
                late_line,
                strobe.line,
                now
                ));
      pulse = 1'b1;
    end
    if (pulse) begin
      scoreboard.plan.strobe(now);
      // an early strobe is not checked here, so a case reads STROBE_TIME only after accepted ones
      strobe_time_known = time_set_cycle >= 0 && now >= time_set_cycle + TIME_IN_FORCE;
      strobe_host_time  = host_time_at(now);
    end
    frame_strobe <= pulse;
  endfunction

  // ADC SAMPLES
  function automatic void adc_drive(longint now);
    logic [WIDE_W*4-1:0] value = '0;
    logic [ ADC_W*4-1:0] narrow;
    if (now >= 0 && adc_fd != 0) begin
      int count;
      if (adc_wide) count = $fscanf(adc_fd, "%h\n", value);
      else begin
        count = $fscanf(adc_fd, "%h\n", narrow);
        for (int i = 0; i < 4; i++)
        value[WIDE_W*i+:WIDE_W] = WIDE_W'($signed(narrow[ADC_W*i+:ADC_W])) <<< WIDE_FRAC;
      end
      if (count == 1) begin
        adc_lines++;
      end else begin
        $fclose(adc_fd);
        adc_fd = 0;
        value  = '0;
        $display("ADC input ends after %0d cycles, zero input from case cycle %0d", adc_lines, now);
      end
    end
    adc_input_q <= value;
  endfunction

  // CYCLE LOOP
  // Outputs of the cycle that just ended are sampled first, then the inputs of the next are driven.
  always @(posedge clk) begin
    longint ended;
    longint now;
    ended = tb_cycle - CASE_ORIGIN;
    tb_cycle++;
    now = tb_cycle - CASE_ORIGIN;
    probe_cycle <= now;

    if (ready_to_run) begin
      // Sample
      for (int i = GAIN_LINE - 1; i > 0; i--) gain_line_q[i] <= gain_line_q[i-1];
      gain_line_q[0] <= amp_gain;
      if (rst_n) begin
        if (m_axis_rec_tvalid && m_axis_rec_tready) scoreboard.record_beat(ended, m_axis_rec_tdata);
        if (m_axis_llr_tvalid && m_axis_llr_tready)
          scoreboard.llr_beat(ended, m_axis_llr_tdata, m_axis_llr_tkeep, m_axis_llr_tlast,
                              m_axis_llr_tuser);
        host_sample(ended);
        port_check(ended);
        port_expect.check(ended, irq, amp_gain, amp_clipped);
      end

      // End of the case
      if (now == settings.cycles) finish_case();

      // Drive
      reset_drive(now);
      if (tb_cycle >= reset_release) begin
        rst_n <= 1'b1;
        host_drive(now);
      end else begin
        host_idle();
      end
      strobe_drive(now);
      adc_drive(now);
      m_axis_llr_tready <= llr_sink.next() && !port_expect.hold(EXPECT_HOLD_LLR, now);
      m_axis_rec_tready <= rec_sink.next() && !port_expect.hold(EXPECT_HOLD_REC, now);
    end
  end

  // CONFIGURATION UPSET
  // The copy's hierarchical name is given at build time, so the testbench names no RTL signal of
  // its own. A case that asks for an upset fails when none is given.
  always @(negedge clk) begin
    longint value;
    if (ready_to_run && port_expect.upset(tb_cycle - CASE_ORIGIN, value)) begin
`ifdef JH_TB_UPSET_TARGET
      force `JH_TB_UPSET_TARGET = value;
      release `JH_TB_UPSET_TARGET;
      $display("cycle %0d: configuration copy forced to 0x%0h", tb_cycle - CASE_ORIGIN, value);
`else
      tb_fail("expect.txt asks for a configuration upset and no JH_TB_UPSET_TARGET is defined");
`endif
    end
  end

  // A synthesized netlist has no inner signals to probe, so a case run on it gets no symbol or
  // stage files and cannot judge MER.
`ifndef JH_TB_NETLIST
  // SYMBOL PROBE
  // The loops' output symbols are taken inside the top, with the context of each detected
  // record, so that summarize.py can measure MER against the transmitted symbols.
  int symbols_fd = 0;
  int symbol_records_fd = 0;

  initial begin
    symbols_fd = $fopen("symbols_out.txt", "w");
    symbol_records_fd = $fopen("symbol_records.txt", "w");
    if (symbols_fd == 0 || symbol_records_fd == 0) tb_fail("cannot write the symbol probe files");
    else $fdisplay(symbols_fd, "# sym_one %0d", SYM_ONE);
  end

  always @(posedge clk) begin
    if (ready_to_run && rst_n && symbols_fd != 0) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (u_dut.loops_demap_valid[p]) begin
          jh_symbol_t symbol;
          symbol = u_dut.loops_demap_symbol[p];
          $fdisplay(symbols_fd, "%0d %0d %0d %0d %0d %0d", probe_cycle, int'(symbol.ctx),
                    int'(symbol.first), int'(symbol.last), int'(symbol.data.re),
                    int'(symbol.data.im));
        end
      end
      if (m_axis_rec_tvalid && m_axis_rec_tready) begin
        jh_record_t record;
        record = jh_record_t'(m_axis_rec_tdata);
        $fdisplay(symbol_records_fd, "%0d %0d %0d %0d", int'(record.frame), int'(record.index),
                  int'(record.status), int'(record.ctx));
      end
    end
  end

  // SELECT PROBE
  // With +select_dump=N the first N matched-filter outputs of every arm of a context are
  // written to select_out.txt, so that a case can judge their filter history against the model.
  int select_fd = 0;
  int select_count = 0;

  initial begin
    if ($value$plusargs("select_dump=%d", select_count) && select_count > 0) begin
      select_fd = $fopen("select_out.txt", "w");
      if (select_fd == 0) tb_fail("cannot write select_out.txt");
    end
  end

  always @(posedge clk) begin
    if (ready_to_run && rst_n && select_fd != 0) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (u_dut.select_all_valid[p] && int'(u_dut.select_all_sample[p].index) < select_count) begin
          jh_sel_sample_t sample;
          sample = u_dut.select_all_sample[p];
          $fdisplay(select_fd, "%0d %0d %0d %0d %0d %0d", probe_cycle, int'(sample.ctx),
                    int'(sample.index), int'(sample.exponent), int'(sample.data.re),
                    int'(sample.data.im));
        end
      end
    end
  end

  final begin
    if (select_fd != 0) $fclose(select_fd);
    if (symbols_fd != 0) $fclose(symbols_fd);
    if (symbol_records_fd != 0) $fclose(symbol_records_fd);
  end

  // STAGE PROBE
  // With +stage_probe the testbench also writes the arm commands, acquisition results, the bins of
  // +stage_bins=<mask>, select's wideband samples and the loops' matched-filter outputs, for the
  // stage-by-stage figures of dv/tests/measure_stages.py. No check reads them.
  int stage_fd[5] = '{default: 0};
  logic [NUM_BINS-1:0] stage_bins = '0;

  initial begin
    if ($test$plusargs("stage_probe")) begin
      automatic
      string
      names[5] = '{
          "stage_arm.txt",
          "stage_acq.txt",
          "stage_bins.txt",
          "stage_wide.txt",
          "stage_mf.txt"
      };
      void'($value$plusargs("stage_bins=%h", stage_bins));
      foreach (names[i]) begin
        stage_fd[i] = $fopen(names[i], "w");
        if (stage_fd[i] == 0) tb_fail({"cannot write ", names[i]});
      end
    end
  end

  always @(posedge clk) begin
    if (ready_to_run && rst_n && stage_fd[0] != 0) begin
      if (u_dut.plan_all_arm_valid) begin
        $fdisplay(stage_fd[0], "%0d %0d %0d %0d %0d %0d %0d %0d %0d", probe_cycle,
                  int'(u_dut.plan_all_arm.ctx), int'(u_dut.plan_all_arm.frame),
                  int'(u_dut.plan_all_arm.index), int'(u_dut.plan_all_arm.entry.bin),
                  int'(u_dut.plan_all_arm.entry.rate), int'(u_dut.plan_all_arm.entry.offset),
                  longint'(u_dut.plan_all_arm.open_tick), longint'(u_dut.plan_all_arm.close_tick));
      end
      if (u_dut.acq_all_valid) begin
        $fdisplay(stage_fd[1], "%0d %0d %0d %0d %0d %0d %0d %0d %0d", probe_cycle,
                  int'(u_dut.acq_all_result.ctx), int'(u_dut.acq_all_result.start_index),
                  int'(u_dut.acq_all_result.tau), int'(u_dut.acq_all_result.phase),
                  int'(u_dut.acq_all_result.freq), int'(u_dut.acq_all_result.amplitude),
                  int'(u_dut.acq_all_result.gain.mant), int'(u_dut.acq_all_result.gain.exponent));
      end
      if (u_dut.chan_tbg_valid) begin
        for (int i = 0; i < BINS_PER_CYCLE; i++) begin
          if (stage_bins[u_dut.chan_tbg_bins[i].bin])
            $fdisplay(
                stage_fd[2],
                "%0d %0d %0d %0d",
                longint'(u_dut.chan_tbg_bins[i].frame),
                int'(u_dut.chan_tbg_bins[i].bin),
                int'(u_dut.chan_tbg_bins[i].data.re),
                int'(u_dut.chan_tbg_bins[i].data.im)
            );
        end
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (u_dut.select_hold_valid[p])
          $fdisplay(
              stage_fd[3],
              "%0d %0d %0d %0d",
              int'(u_dut.select_hold_sample[p].ctx),
              int'(u_dut.select_hold_sample[p].index),
              int'(u_dut.select_hold_sample[p].data.re),
              int'(u_dut.select_hold_sample[p].data.im)
          );
      end
    end
  end

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_stage_mf
    always @(posedge clk) begin
      if (ready_to_run && rst_n && stage_fd[4] != 0 && u_dut.u_loops.g_pipe[p].mf_engine_valid)
      begin
        $fdisplay(stage_fd[4], "%0d %0d %0d %0d",
                  int'(u_dut.u_loops.g_pipe[p].mf_engine_sample.ctx),
                  int'(u_dut.u_loops.g_pipe[p].mf_engine_sample.index),
                  int'(u_dut.u_loops.g_pipe[p].mf_engine_sample.data.re),
                  int'(u_dut.u_loops.g_pipe[p].mf_engine_sample.data.im));
      end
    end
  end

  final begin
    foreach (stage_fd[i]) if (stage_fd[i] != 0) $fclose(stage_fd[i]);
  end

`endif

  // RESULT
  task automatic finish_case();
    if (axil_busy || axil_actions.size() != 0)
      tb_fail($sformatf("%0d host actions not done at the end", axil_actions.size() + axil_busy));
    if (strobes.size() != 0) tb_fail($sformatf("%0d strobes not issued", strobes.size()));
    if (resets.size() != 0) tb_fail($sformatf("%0d resets not issued", resets.size()));
    scoreboard.finish(settings.cycles);
    port_expect.finish();
    u_cover.report();
    if (tb_errors == 0 && scoreboard.records_checked > 0) begin
      $display("TEST PASSED: %0d records, %0d packets", scoreboard.records_checked,
               scoreboard.packets_checked);
    end else begin
      $display("TEST FAILED: %0d errors, %0d records checked", tb_errors,
               scoreboard.records_checked);
    end
    $finish;
  endtask

endmodule
