// Testbench of the host registers, plan window and AXI4-Lite channel ordering.
`timescale 1ns / 1ps
module tb_host;
  import jh_pkg::*;

  localparam int ACC_RO = 0;
  localparam int ACC_RW = 1;
  localparam int ACC_WO = 2;
  localparam int ACC_RW1C = 3;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_in_n = 1'b1;
  logic rst_n;
  always #5 clk = ~clk;

  jh_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_n)
  );

  // DUT PORTS
  logic awvalid = 0, awready, wvalid = 0, wready, bvalid, bready = 0;
  logic arvalid = 0, arready, rvalid, rready = 0;
  logic [AXIL_ADDR_W-1:0] awaddr = '0, araddr = '0;
  logic [31:0] wdata = '0, rdata;
  logic [3:0] wstrb = '0;
  logic [1:0] bresp, rresp;
  logic irq;
  jh_cfg_t cfg;
  logic win_valid;
  jh_plan_win_req_t win_req;
  logic win_rsp_valid;
  jh_plan_win_rsp_t win_rsp;
  jh_front_status_t front_status = '0;
  jh_plan_status_t plan_status;
  jh_report_status_t report_status = '0;
  jh_out_status_t out_status = '0;

  jh_host dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (awvalid),
      .s_axil_awready     (awready),
      .s_axil_awaddr      (awaddr),
      .s_axil_awprot      (3'b000),
      .s_axil_wvalid      (wvalid),
      .s_axil_wready      (wready),
      .s_axil_wdata       (wdata),
      .s_axil_wstrb       (wstrb),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (bready),
      .s_axil_bresp       (bresp),
      .s_axil_arvalid     (arvalid),
      .s_axil_arready     (arready),
      .s_axil_araddr      (araddr),
      .s_axil_arprot      (3'b000),
      .s_axil_rvalid      (rvalid),
      .s_axil_rready      (rready),
      .s_axil_rdata       (rdata),
      .s_axil_rresp       (rresp),
      .host_irq           (irq),
      .host_all_cfg       (cfg),
      .host_plan_win_valid(win_valid),
      .host_plan_win_req  (win_req),
      .plan_host_win_valid(win_rsp_valid),
      .plan_host_win_rsp  (win_rsp),
      .front_host_status  (front_status),
      .plan_host_status   (plan_status),
      .report_host_status (report_status),
      .out_host_status    (out_status)
  );

  // TIMEBASE AND PLAN STATUS
  logic [TICK_W-1:0] free_tick;
  logic [1:0] bank_valid = '0;
  logic active_bank = 0, commit_pending = 0, draining = 0, strobe_early = 0;
  logic [FRAME_NUM_W-1:0] frame = '0;
  logic [TICK_W-1:0] strobe_time = '0;
  logic [NUM_CTX-1:0] ctx_busy = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_tick <= '0;
    else free_tick <= free_tick + 2;
  end

  always_comb begin
    plan_status.bank_valid = bank_valid;
    plan_status.active_bank = active_bank;
    plan_status.commit_pending = commit_pending;
    plan_status.draining = draining;
    plan_status.strobe_early = strobe_early;
    plan_status.frame = frame;
    plan_status.time_now = free_tick + cfg.plan.time_offset;
    plan_status.strobe_time = strobe_time;
    plan_status.ctx_busy = ctx_busy;
  end

  // PLAN WINDOW MODEL
  logic [31:0] win_mem[PLAN_ENTRIES*4];
  logic win_protected = 0;
  int commits = 0;
  int last_commit_count = -1;
  logic p1_valid = 0, p2_valid = 0;
  jh_plan_win_rsp_t p1_rsp, p2_rsp;
  int win_requests = 0;

  initial for (int i = 0; i < PLAN_ENTRIES * 4; i++) win_mem[i] = '0;

  always @(posedge clk) begin
    p2_valid <= p1_valid;
    p2_rsp   <= p1_rsp;
    p1_valid <= win_valid;
    p1_rsp   <= '0;
    if (win_valid) begin
      win_requests++;
      if (win_req.commit) begin
        if (win_protected || win_req.wdata > 32'd4096) p1_rsp.error <= 1'b1;
        else begin
          win_protected = 1;
          commits++;
          last_commit_count = int'(win_req.wdata);
        end
      end else if (win_req.write) begin
        if (win_protected) p1_rsp.error <= 1'b1;
        else win_mem[win_req.addr] = win_req.wdata;
      end else begin
        p1_rsp.rdata <= win_mem[win_req.addr];
      end
    end
  end
  assign win_rsp_valid = p2_valid;
  assign win_rsp = p2_rsp;

  // REGISTER TABLE FROM THE SPECIFICATION
  int reg_access[int];
  bit reg_has_reset[int];
  logic [31:0] reg_reset[int];
  logic [31:0] reg_mask[int];
  string reg_name[int];
  logic [31:0] expected[int];
  int errors = 0;

  task automatic load_table();
    int fd, n, access, has_reset;
    logic [31:0] addr, reset, mask;
    string name;
    fd = $fopen("regs.txt", "r");
    if (fd == 0) $fatal(1, "regs.txt missing");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %d %d %h %h %s\n", addr, access, has_reset, reset, mask, name);
      if (n == 6) begin
        reg_access[int'(addr)] = access;
        reg_has_reset[int'(addr)] = has_reset[0];
        reg_reset[int'(addr)] = reset;
        reg_mask[int'(addr)] = mask;
        reg_name[int'(addr)] = name;
      end
    end
    $fclose(fd);
    if (reg_access.num() < 40) $fatal(1, "register table too short: %0d", reg_access.num());
  endtask

  function automatic int addr_of(string name);
    foreach (reg_name[a]) if (reg_name[a] == name) return a;
    $fatal(1, "no register %s", name);
    return -1;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // AXI DRIVERS
  // Signals change at the falling edge. A handshake is decided by the
  // ready sampled just after it, which holds until the next rising edge.
  int ready_delay_max = 3;

  task automatic drive_aw(logic [AXIL_ADDR_W-1:0] addr, int delay);
    bit done = 0;
    repeat (delay) @(negedge clk);
    awaddr  = addr;
    awvalid = 1;
    while (!done) begin
      #1 done = awready;
      @(negedge clk);
    end
    awvalid = 0;
    awaddr  = $urandom;
  endtask

  task automatic drive_w(logic [31:0] data, logic [3:0] strb, int delay);
    bit done = 0;
    repeat (delay) @(negedge clk);
    wdata  = data;
    wstrb  = strb;
    wvalid = 1;
    while (!done) begin
      #1 done = wready;
      @(negedge clk);
    end
    wvalid = 0;
    wdata  = $urandom;
  endtask

  task automatic take_b(output logic [1:0] resp);
    bit done = 0;
    repeat ($urandom_range(ready_delay_max)) @(negedge clk);
    bready = 1;
    while (!done) begin
      #1 done = bvalid;
      resp = bresp;
      @(negedge clk);
    end
    bready = 0;
  endtask

  task automatic drive_ar(logic [AXIL_ADDR_W-1:0] addr, int delay);
    bit done = 0;
    repeat (delay) @(negedge clk);
    araddr  = addr;
    arvalid = 1;
    while (!done) begin
      #1 done = arready;
      @(negedge clk);
    end
    arvalid = 0;
    araddr  = $urandom;
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] resp);
    bit done = 0;
    repeat ($urandom_range(ready_delay_max)) @(negedge clk);
    rready = 1;
    while (!done) begin
      #1 done = rvalid;
      data = rdata;
      resp = rresp;
      @(negedge clk);
    end
    rready = 0;
  endtask

  // order 0 address first, 1 data first, 2 together
  task automatic axi_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb,
                           int order, output logic [1:0] resp);
    int gap = $urandom_range(1, 4);
    fork
      drive_aw(addr, order == 1 ? gap : 0);
      drive_w(data, strb, order == 0 ? gap : 0);
      take_b(resp);
    join
  endtask

  task automatic axi_read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    fork
      drive_ar(addr, 0);
      take_r(data, resp);
    join
  endtask

  task automatic write_expect(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb,
                              logic [1:0] want);
    logic [1:0] resp;
    axi_write(addr, data, strb, $urandom_range(2), resp);
    if (resp !== want) fail($sformatf("write 0x%05x: resp %0d, expected %0d", addr, resp, want));
  endtask

  task automatic read_expect(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] want,
                             logic [1:0] want_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== want_resp || data !== want)
      fail($sformatf(
           "read 0x%05x: 0x%08x resp %0d, expected 0x%08x resp %0d",
           addr,
           data,
           resp,
           want,
           want_resp
           ));
  endtask

  function automatic logic [31:0] strb_bits(logic [3:0] strb);
    for (int b = 0; b < 4; b++) strb_bits[8*b+:8] = {8{strb[b]}};
  endfunction

  // EXPECTED READ VALUES OF STATUS REGISTERS
  function automatic logic [31:0] status_value(string name);
    case (name)
      "ID": return 32'h4A48_0001;
      "STATUS":
      return {
        25'd0,
        report_status.overflow,
        strobe_early,
        draining,
        commit_pending,
        active_bank,
        bank_valid
      };
      "FRAME": return 32'(frame);
      "STROBE_TIME_LO": return strobe_time[31:0];
      "STROBE_TIME_HI": return 32'(strobe_time[47:32]);
      "FRONT_GAIN": return 32'(front_status.gain);
      "FRONT_POWER": return 32'(front_status.window_power);
      "FRONT_EVENTS": return {front_status.attack_count, front_status.clip_count};
      "REC_SENT": return report_status.records_sent;
      "REC_LOST": return 32'(report_status.lost_records);
      "OUT_PACKETS": return out_status.packets_sent;
      "OUT_DROPPED": return out_status.bursts_dropped;
      "OUT_FREE_PAGES": return 32'(out_status.free_pages);
      "CTX_BUSY_LO": return ctx_busy[31:0];
      "CTX_BUSY_HI": return ctx_busy[63:32];
      default: return 32'hDEAD_BEEF;
    endcase
  endfunction

  // CONFIGURATION MAPPING
  task automatic check_cfg();
    logic [31:0] stage[3];
    stage[0] = expected[addr_of("LOOP_STAGE0")];
    stage[1] = expected[addr_of("LOOP_STAGE1")];
    stage[2] = expected[addr_of("LOOP_STAGE2")];
    if (cfg.datapath_reset !== expected[addr_of(
            "CTRL"
        )][0] || cfg.front.agc_enable !== expected[addr_of(
            "CTRL"
        )][1] || cfg.front.gain_manual !== expected[addr_of(
            "GAIN_MANUAL"
        )][9:0] || cfg.front.gain_min !== expected[addr_of(
            "GAIN_LIMITS"
        )][9:0] || cfg.front.gain_max !== expected[addr_of(
            "GAIN_LIMITS"
        )][25:16] || cfg.front.gain_ref !== expected[addr_of(
            "GAIN_REF"
        )][9:0] || cfg.front.amp_latency !== expected[addr_of(
            "AMP_LATENCY"
        )][5:0] || cfg.front.dc_shift !== expected[addr_of(
            "FRONT_FILTER"
        )][4:0] || cfg.front.window_log2 !== expected[addr_of(
            "FRONT_FILTER"
        )][12:8] || cfg.front.attack_power !== expected[addr_of(
            "ATTACK"
        )][15:0] || cfg.front.attack_clips !== expected[addr_of(
            "ATTACK"
        )][23:16] || cfg.front.attack_step !== expected[addr_of(
            "AGC_STEPS"
        )][7:0] || cfg.front.decay_step !== expected[addr_of(
            "AGC_STEPS"
        )][11:8] || cfg.front.decay_interval !== expected[addr_of(
            "AGC_TIMES"
        )][15:0] || cfg.front.hold_cycles !== expected[addr_of(
            "AGC_TIMES"
        )][31:16] || cfg.front.target_power !== expected[addr_of(
            "AGC_TARGET"
        )][15:0] || cfg.sob.preamble !== {expected[addr_of(
            "PREAMBLE_HI"
        )], expected[addr_of(
            "PREAMBLE_LO"
        )]} || cfg.sob.threshold_low !== expected[addr_of(
            "SOB_THRESHOLD"
        )][15:0] || cfg.sob.threshold_high !== expected[addr_of(
            "SOB_THRESHOLD"
        )][31:16] || cfg.sob.search_steps !== expected[addr_of(
            "SOB_SEARCH"
        )][7:0] || cfg.loops.stage_symbols[0] !== expected[addr_of(
            "LOOP_STAGE_SYMBOLS"
        )][11:0] || cfg.loops.stage_symbols[1] !== expected[addr_of(
            "LOOP_STAGE_SYMBOLS"
        )][27:16] || cfg.loops.quad_shift !== expected[addr_of(
            "LOOP_MISC"
        )][4:0] || cfg.loops.quad_enable !== expected[addr_of(
            "LOOP_MISC"
        )][8] || cfg.loops.gain_shift !== expected[addr_of(
            "LOOP_MISC"
        )][20:16] || cfg.plan.guard !== expected[addr_of(
            "GUARD"
        )][13:0])
      fail("configuration does not match the registers");
    for (int s = 0; s < 3; s++) begin
      if (cfg.loops.carrier_kp_shift[s] !== stage[s][4:0]
          || cfg.loops.carrier_ki_shift[s] !== stage[s][12:8]
          || cfg.loops.timing_kp_shift[s] !== stage[s][20:16]
          || cfg.loops.timing_ki_shift[s] !== stage[s][28:24])
        fail($sformatf("loop stage %0d configuration does not match", s));
    end
  endtask

  // HOST TIME CHECK
  logic [TICK_W-1:0] time_expect;
  bit time_check_armed = 0;
  int time_checks = 0;
  logic [TICK_W-1:0] offset_prev, tick_prev;
  always @(negedge clk) begin
    if (rst_n && time_check_armed && cfg.plan.time_offset != offset_prev) begin
      time_checks++;
      if (tick_prev + cfg.plan.time_offset != time_expect)
        fail($sformatf(
             "host time %h in the write cycle, expected %h",
             tick_prev + cfg.plan.time_offset,
             time_expect
             ));
    end
    offset_prev = cfg.plan.time_offset;
    tick_prev   = free_tick;
  end

  // NOTHING ACCEPTED IN RESET
  int reset_cycles_checked = 0;
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_cycles_checked++;
      if (awready || wready || arready) fail("a channel is ready in reset");
    end
  end

  // TEST SEQUENCE
  logic [31:0] data, value;
  logic [1:0] resp, resp2;
  int a;
  int holes[$] = '{
      'h0000C,
      'h0001C,
      'h00038,
      'h0003C,
      'h00070,
      'h00090,
      'h000B4,
      'h000D4,
      'h000E8,
      'h000FC,
      'h00100,
      'h0FFFC,
      'h20000,
      'h3FFFC
  };

  initial begin
    load_table();
    out_status.free_pages = 16'd1024;
    // A falling edge at the start sets every reset flop before the first clock.
    #1 rst_in_n = 0;

    // reset with requests already waiting
    repeat (4) @(negedge clk);
    arvalid  = 1;
    araddr   = 18'(addr_of("ID"));
    rst_in_n = 1;
    // The first transfer is accepted in the first cycle after the release.
    while (!rst_n) @(negedge clk);
    #1;
    if (!arready) fail("read not accepted in the first cycle after reset");
    @(negedge clk);
    arvalid = 0;
    take_r(data, resp);
    if (data !== 32'h4A48_0001 || resp !== OKAY) fail("first read after reset");
    if (reset_cycles_checked < 5) fail("reset window not observed");

    // reset values
    foreach (reg_access[addr]) begin
      expected[addr] = reg_reset[addr];
      if (reg_has_reset[addr] && reg_name[addr] != "TIME_LO")
        read_expect(18'(addr), reg_access[addr] == ACC_WO ? 32'd0 : reg_reset[addr], OKAY);
    end
    check_cfg();

    // read-write registers
    foreach (reg_access[addr]) begin
      if (reg_access[addr] == ACC_RW && !(reg_name[addr] inside {"TIME_LO", "TIME_HI"})) begin
        for (int k = 0; k < 3; k++) begin
          data = $urandom;
          write_expect(18'(addr), data, 4'hF, OKAY);
          expected[addr] = data & reg_mask[addr];
          read_expect(18'(addr), expected[addr], OKAY);
        end
        // partial strobe
        data  = $urandom;
        value = strb_bits(4'b0101);
        write_expect(18'(addr), data, 4'b0101, OKAY);
        expected[addr] = (expected[addr] & ~value) | (data & value & reg_mask[addr]);
        read_expect(18'(addr), expected[addr], OKAY);
      end
    end
    check_cfg();

    // read-only registers ignore writes
    front_status = {$urandom, $urandom};
    report_status = {$urandom, $urandom, $urandom};
    out_status = {$urandom, $urandom, $urandom};
    frame = $urandom;
    strobe_time = {$urandom, $urandom};
    ctx_busy = {$urandom, $urandom};
    bank_valid = 2'b10;
    active_bank = 1;
    commit_pending = 1;
    draining = 0;
    strobe_early = 1;
    @(negedge clk);
    foreach (reg_access[addr]) begin
      if (reg_access[addr] == ACC_RO) begin
        write_expect(18'(addr), $urandom, 4'hF, OKAY);
        read_expect(18'(addr), status_value(reg_name[addr]) & reg_mask[addr], OKAY);
      end
    end

    // holes
    foreach (holes[i]) begin
      if (reg_access.exists(holes[i])) $fatal(1, "hole list overlaps a register");
      write_expect(18'(holes[i]), $urandom, 4'hF, SLVERR);
      read_expect(18'(holes[i]), 32'd0, SLVERR);
    end
    check_cfg();

    // interrupts
    write_expect(18'(addr_of("IRQ_STATUS")), 32'hF, 4'hF, OKAY);
    read_expect(18'(addr_of("IRQ_STATUS")), 32'h0, OKAY);
    write_expect(18'(addr_of("IRQ_ENABLE")), 32'h4, 4'hF, OKAY);
    expected[addr_of("IRQ_ENABLE")] = 32'h4;
    if (irq !== 1'b0) fail("irq high with nothing pending");
    @(negedge clk) frame = frame + 1;
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) fail("irq high for a disabled source");
    read_expect(18'(addr_of("IRQ_STATUS")), 32'h8, OKAY);
    @(negedge clk) out_status.bursts_dropped = out_status.bursts_dropped + 1;
    repeat (3) @(negedge clk);
    if (irq !== 1'b1) fail("irq low with an enabled source pending");
    @(negedge clk) report_status.lost_records = report_status.lost_records + 1;
    strobe_early = 0;
    @(negedge clk) strobe_early = 1;
    repeat (3) @(negedge clk);
    read_expect(18'(addr_of("IRQ_STATUS")), 32'hF, OKAY);
    write_expect(18'(addr_of("IRQ_STATUS")), 32'h4, 4'hF, OKAY);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("irq still high after its bit was cleared");
    read_expect(18'(addr_of("IRQ_STATUS")), 32'hB, OKAY);
    write_expect(18'(addr_of("IRQ_STATUS")), 32'hFF, 4'h1, OKAY);
    read_expect(18'(addr_of("IRQ_STATUS")), 32'h0, OKAY);

    // plan window
    for (int k = 0; k < 40; k++) begin
      a = $urandom_range(PLAN_ENTRIES * 4 - 1);
      data = $urandom;
      write_expect(18'h10000 + 18'(4 * a), data, 4'hF, OKAY);
      read_expect(18'h10000 + 18'(4 * a), data, OKAY);
      if (win_mem[a] !== data) fail("plan window word not written");
    end
    a = 77;
    write_expect(18'h10000 + 18'(4 * a), 32'h1122_3344, 4'hF, OKAY);
    write_expect(18'h10000 + 18'(4 * a), 32'hAABB_CCDD, 4'b1010, OKAY);
    read_expect(18'h10000 + 18'(4 * a), 32'hAA22_CC44, OKAY);
    write_expect(18'(addr_of("PLAN_COMMIT")), 32'd4097, 4'hF, SLVERR);
    if (commits != 0 || win_protected) fail("commit over 4,096 reached the plan");
    write_expect(18'(addr_of("PLAN_COMMIT")), 32'hFFFF_0010, 4'h1, OKAY);
    if (commits != 1 || last_commit_count != 16) fail("commit count not passed on");
    write_expect(18'h10000 + 18'(4 * a), 32'h5555_5555, 4'hF, SLVERR);
    write_expect(18'h10000 + 18'(4 * a), 32'h5555_5555, 4'h3, SLVERR);
    write_expect(18'(addr_of("PLAN_COMMIT")), 32'd3, 4'hF, SLVERR);
    read_expect(18'h10000 + 18'(4 * a), 32'hAA22_CC44, OKAY);
    read_expect(18'(addr_of("PLAN_COMMIT")), 32'd0, OKAY);
    win_protected = 0;
    write_expect(18'h10000 + 18'(4 * a), 32'h5555_5555, 4'hF, OKAY);
    read_expect(18'h10000 + 18'(4 * a), 32'h5555_5555, OKAY);

    // read and write of one register in one cycle
    for (int k = 0; k < 6; k++) begin
      a = addr_of(k % 2 ? "GUARD" : "SOB_SEARCH");
      data = $urandom;
      fork
        begin
          axi_write(18'(a), data, 4'hF, 2, resp);
        end
        begin
          axi_read(18'(a), value, resp2);
        end
      join
      if (value !== expected[a] || resp !== OKAY || resp2 !== OKAY)
        fail($sformatf(
             "read beside a write returned 0x%08x, expected the old 0x%08x", value, expected[a]));
      expected[a] = data & reg_mask[a];
      read_expect(18'(a), expected[a], OKAY);
    end

    // window read beside a window write
    for (int k = 0; k < 6; k++) begin
      data = $urandom;
      fork
        axi_write(18'h10000 + 18'(4 * k), data, 4'hF, k % 3, resp);
        axi_read(18'h10000 + 18'(4 * (k + 100)), value, resp2);
      join
      if (resp !== OKAY || resp2 !== OKAY || value !== win_mem[k+100] || win_mem[k] !== data)
        fail("window read beside a window write");
    end

    // random channel orders and response backpressure
    ready_delay_max = 6;
    for (int k = 0; k < 150; k++) begin
      a = addr_of(k % 3 == 0 ? "AGC_TIMES" : (k % 3 == 1 ? "PREAMBLE_LO" : "LOOP_MISC"));
      data = $urandom;
      write_expect(18'(a), data, 4'hF, OKAY);
      expected[a] = data & reg_mask[a];
      if ($urandom_range(1)) read_expect(18'(a), expected[a], OKAY);
    end
    check_cfg();

    // host time
    time_expect = 48'h1234_FFFF_FFF0;
    write_expect(18'(addr_of("TIME_LO")), 32'hFFFF_FFF0, 4'hF, OKAY);
    time_check_armed = 1;
    write_expect(18'(addr_of("TIME_HI")), 32'hABCD_1234, 4'hF, OKAY);
    time_check_armed = 0;
    if (time_checks != 1) fail("host time offset did not change once");
    repeat (20) @(negedge clk);
    fork
      drive_ar(18'(addr_of("TIME_LO")), 0);
      take_r(data, resp);
    join
    read_expect(18'(addr_of("TIME_HI")), 32'h0000_1235, OKAY);
    if (data > 32'h0000_1000) fail($sformatf("TIME_LO read 0x%08x after the carry", data));
    time_expect = 48'h0000_0000_0100;
    write_expect(18'(addr_of("TIME_LO")), 32'h0000_0100, 4'hF, OKAY);
    time_check_armed = 1;
    write_expect(18'(addr_of("TIME_HI")), 32'h0, 4'hF, OKAY);
    time_check_armed = 0;
    if (time_checks != 2) fail("host time offset did not change");

    // datapath reset bit
    write_expect(18'(addr_of("CTRL")), 32'h1, 4'hF, OKAY);
    expected[addr_of("CTRL")] = 32'h1;
    check_cfg();

    // reset in mid-traffic, then an access in the first cycle after it
    fork
      begin
        logic [1:0] r;
        axi_write(18'(addr_of("GUARD")), 32'h1234, 4'hF, 0, r);
      end
      begin
        repeat (1) @(negedge clk);
        rst_in_n = 0;
      end
    join_any
    disable fork;
    awvalid = 0;
    wvalid  = 0;
    bready  = 0;
    repeat (3) @(negedge clk);
    arvalid  = 1;
    araddr   = 18'(addr_of("GUARD"));
    rst_in_n = 1;
    while (!rst_n) @(negedge clk);
    #1;
    if (!arready) fail("read not accepted in the first cycle after the second reset");
    @(negedge clk);
    arvalid = 0;
    take_r(data, resp);
    if (data !== 32'd64 || resp !== OKAY) fail("GUARD not back to its reset value");
    if (cfg.datapath_reset !== 1'b0) fail("datapath reset bit survived the reset");

    if (win_requests < 50) fail("plan window hardly used");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog");
  end

endmodule
