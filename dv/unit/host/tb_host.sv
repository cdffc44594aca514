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
  logic dp_reset;
  logic front_copy_valid, sob_copy_valid, loops_copy_valid, plan_copy_valid;
  jh_cfg_front_t front_copy_mask, front_copy_data, front_copy;
  jh_cfg_sob_t sob_copy_mask, sob_copy_data, sob_copy;
  jh_cfg_loops_t loops_copy_mask, loops_copy_data, loops_copy;
  jh_cfg_plan_t plan_copy_mask, plan_copy_data, plan_copy;
  logic tbg_start, tbg_clear, tbg_abort;
  jh_tbg_burst_t tbg_burst;
  jh_tbg_status_t tbg_status = '0;
  logic win_valid;
  jh_plan_win_req_t win_req;
  logic win_rsp_valid;
  jh_plan_win_rsp_t win_rsp;
  jh_front_status_t front_status = '0;
  jh_plan_status_t plan_status;
  jh_report_status_t report_status = '0;
  jh_out_status_t out_status = '0;

  jh_host dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (awvalid),
      .s_axil_awready       (awready),
      .s_axil_awaddr        (awaddr),
      .s_axil_awprot        (3'b000),
      .s_axil_wvalid        (wvalid),
      .s_axil_wready        (wready),
      .s_axil_wdata         (wdata),
      .s_axil_wstrb         (wstrb),
      .s_axil_bvalid        (bvalid),
      .s_axil_bready        (bready),
      .s_axil_bresp         (bresp),
      .s_axil_arvalid       (arvalid),
      .s_axil_arready       (arready),
      .s_axil_araddr        (araddr),
      .s_axil_arprot        (3'b000),
      .s_axil_rvalid        (rvalid),
      .s_axil_rready        (rready),
      .s_axil_rdata         (rdata),
      .s_axil_rresp         (rresp),
      .host_irq             (irq),
      .host_all_dp_reset    (dp_reset),
      .host_front_copy_valid(front_copy_valid),
      .host_front_copy_mask (front_copy_mask),
      .host_front_copy_data (front_copy_data),
      .host_sob_copy_valid  (sob_copy_valid),
      .host_sob_copy_mask   (sob_copy_mask),
      .host_sob_copy_data   (sob_copy_data),
      .host_loops_copy_valid(loops_copy_valid),
      .host_loops_copy_mask (loops_copy_mask),
      .host_loops_copy_data (loops_copy_data),
      .host_plan_copy_valid (plan_copy_valid),
      .host_plan_copy_mask  (plan_copy_mask),
      .host_plan_copy_data  (plan_copy_data),
      .copy_host_front      (front_copy),
      .copy_host_sob        (sob_copy),
      .copy_host_loops      (loops_copy),
      .copy_host_plan       (plan_copy),
      .plan_host_tick       (free_tick),
      .host_tbg_start       (tbg_start),
      .host_tbg_clear       (tbg_clear),
      .host_tbg_abort       (tbg_abort),
      .host_tbg_burst       (tbg_burst),
      .tbg_host_status      (tbg_status),
      .host_plan_win_valid  (win_valid),
      .host_plan_win_req    (win_req),
      .plan_host_win_valid  (win_rsp_valid),
      .plan_host_win_rsp    (win_rsp),
      .front_host_status    (front_status),
      .plan_host_status     (plan_status),
      .report_host_status   (report_status),
      .out_host_status      (out_status)
  );

  // OPERATIONAL COPIES
  // Each copy is written by the host, except in a cycle where the testbench upsets it.
  logic upset_front = 0, upset_sob = 0, upset_loops = 0, upset_plan = 0;
  jh_cfg_t upset_value;

  jh_host_cfg_copy #(
      .WIDTH      ($bits(jh_cfg_front_t)),
      .RESET_VALUE(CFG_FRONT_RESET)
  ) u_front_copy (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_copy_valid(front_copy_valid || upset_front),
      .host_copy_mask (upset_front ? '1 : front_copy_mask),
      .host_copy_data (upset_front ? upset_value.front : front_copy_data),
      .copy_all_cfg   (front_copy)
  );

  jh_host_cfg_copy #(
      .WIDTH      ($bits(jh_cfg_sob_t)),
      .RESET_VALUE(CFG_SOB_RESET)
  ) u_sob_copy (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_copy_valid(sob_copy_valid || upset_sob),
      .host_copy_mask (upset_sob ? '1 : sob_copy_mask),
      .host_copy_data (upset_sob ? upset_value.sob : sob_copy_data),
      .copy_all_cfg   (sob_copy)
  );

  jh_host_cfg_copy #(
      .WIDTH      ($bits(jh_cfg_loops_t)),
      .RESET_VALUE(CFG_LOOPS_RESET)
  ) u_loops_copy (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_copy_valid(loops_copy_valid || upset_loops),
      .host_copy_mask (upset_loops ? '1 : loops_copy_mask),
      .host_copy_data (upset_loops ? upset_value.loops : loops_copy_data),
      .copy_all_cfg   (loops_copy)
  );

  jh_host_cfg_copy #(
      .WIDTH      ($bits(jh_cfg_plan_t)),
      .RESET_VALUE(CFG_PLAN_RESET)
  ) u_plan_copy (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_copy_valid(plan_copy_valid || upset_plan),
      .host_copy_mask (upset_plan ? '1 : plan_copy_mask),
      .host_copy_data (upset_plan ? upset_value.plan : plan_copy_data),
      .copy_all_cfg   (plan_copy)
  );

  always_comb begin
    cfg.front = front_copy;
    cfg.sob = sob_copy;
    cfg.loops = loops_copy;
    cfg.plan = plan_copy;
    cfg.datapath_reset = dp_reset;
  end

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
    plan_status.time_now = free_tick + plan_copy.time_offset;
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
  logic tbg_rejected_expect = 0;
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
      "TBG_STATUS":
      return {
        18'd0,
        tbg_status.check_ctx,
        tbg_status.no_context,
        tbg_status.checked,
        tbg_status.checking,
        tbg_status.stopped,
        tbg_rejected_expect,
        tbg_status.sent,
        tbg_status.sending,
        tbg_status.armed
      };
      "TBG_BITS": return tbg_status.bits;
      "TBG_ERRORS": return tbg_status.errors;
      default: return 32'hDEAD_BEEF;
    endcase
  endfunction

  // CONFIGURATION MAPPING
  function automatic string gains_name(int modulation, int length_class);
    return $sformatf("LOOP_GAINS_%0d", LOOP_CLASSES * modulation + length_class);
  endfunction

  task automatic check_cfg();
    logic [31:0] row;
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
        )][7:0] || cfg.loops.quad_shift !== expected[addr_of(
            "LOOP_MISC"
        )][4:0] || cfg.loops.quad_enable !== expected[addr_of(
            "LOOP_MISC"
        )][8] || cfg.loops.gain_shift !== expected[addr_of(
            "LOOP_MISC"
        )][20:16] || cfg.plan.guard !== expected[addr_of(
            "GUARD"
        )][13:0])
      fail("configuration does not match the registers");
    for (int m = 0; m < LOOP_GAIN_MODS; m++) begin
      for (int c = 0; c < LOOP_CLASSES; c++) begin
        row = expected[addr_of(gains_name(m, c))];
        if (cfg.loops.gains[m][c].carrier_kp !== row[4:0]
            || cfg.loops.gains[m][c].carrier_ki !== row[12:8]
            || cfg.loops.gains[m][c].timing_kp !== row[20:16]
            || cfg.loops.gains[m][c].timing_ki !== row[28:24])
          fail($sformatf("loop gains of modulation %0d class %0d do not match", m, c + 7));
      end
    end
  endtask

  // HOST TIME CHECK
  // The write cycle is the one before the write response first shows. The new offset must
  // be in force three cycles after it and make host time of the write cycle the written value.
  logic [TICK_W-1:0] time_expect;
  bit time_check_armed = 0;
  int time_checks = 0;
  logic [TICK_W-1:0] offset_prev, tick_prev, write_tick;
  logic bvalid_prev = 0;
  int   since_response = 99;
  always @(negedge clk) begin
    if (bvalid && !bvalid_prev) begin
      write_tick = tick_prev;
      since_response = 0;
    end else if (since_response < 99) begin
      since_response++;
    end
    if (rst_n && time_check_armed && cfg.plan.time_offset != offset_prev) begin
      time_checks++;
      if (since_response != 2)
        fail($sformatf("time offset changed %0d cycles after the response", since_response));
      if (write_tick + cfg.plan.time_offset != time_expect)
        fail($sformatf(
             "host time %h in the write cycle, expected %h",
             write_tick + cfg.plan.time_offset,
             time_expect
             ));
    end
    offset_prev = cfg.plan.time_offset;
    tick_prev   = free_tick;
    bvalid_prev = bvalid;
  end

  // REFRESH MONITOR
  // With no host traffic every copy write is a refresh visit. A pass is 35 visits in the
  // order of the refresh table, and passes are REFRESH_PERIOD idle cycles apart.
  localparam int PASS_VISITS = 35;
  localparam string GROUP_ORDER = {"FPFFFFFFFFFSSSS", {(PASS_VISITS - 16) {"L"}}, "P"};
  // Fields of the loops' copy that visit 15 (LOOP_MISC) and visits 16 to 33 (LOOP_GAINS rows
  // in address order) rewrite.
  function automatic jh_cfg_loops_t loops_visit_mask(int visit);
    jh_cfg_loops_t mask;
    mask = '0;
    if (visit == 15) begin
      mask.quad_shift  = '1;
      mask.quad_enable = 1'b1;
      mask.gain_shift  = '1;
    end else if (visit > 15 && visit < PASS_VISITS - 1) begin
      mask.gains[(visit-16)/LOOP_CLASSES][(visit-16)%LOOP_CLASSES] = '1;
    end
    return mask;
  endfunction

  bit monitor_on = 0;
  bit monitor_strict = 0;
  bit monitor_gaps = 1;  // a REFRESH_PERIOD write in an idle gap restarts its count
  int monitor_period;
  int run_len = 0, gap_len = 0, runs_seen = 0, copy_write_cycles = 0;
  always @(negedge clk) begin
    if (monitor_on && rst_n) begin
      string group;
      int writes;
      writes = int'(front_copy_valid) + int'(sob_copy_valid) + int'(loops_copy_valid)
          + int'(plan_copy_valid);
      group = front_copy_valid ? "F" : sob_copy_valid ? "S" : loops_copy_valid ? "L"
          : plan_copy_valid ? "P" : "-";
      if (writes > 1) fail("two copies written in one cycle");
      if (writes != 0) begin
        copy_write_cycles++;
        if (monitor_strict && monitor_gaps && run_len == 0 && runs_seen > 0 &&
            gap_len != monitor_period)
          fail($sformatf("refresh passes %0d cycles apart, expected %0d", gap_len, monitor_period));
        if (monitor_strict && (run_len >= PASS_VISITS || group != GROUP_ORDER.substr(
                run_len, run_len
            )))
          fail($sformatf("refresh visit %0d wrote copy %s", run_len, group));
        else if (monitor_strict && loops_copy_valid && loops_copy_mask !== loops_visit_mask(
                run_len
            ))
          fail($sformatf("refresh visit %0d wrote other loop fields", run_len));
        gap_len = 0;
        run_len++;
      end else begin
        if (run_len != 0) begin
          runs_seen++;
          if (monitor_strict && run_len != PASS_VISITS)
            fail($sformatf("refresh pass of %0d visits", run_len));
        end
        run_len = 0;
        gap_len++;
      end
    end else begin
      run_len   = 0;
      gap_len   = 0;
      runs_seen = 0;
    end
  end

  int write_meets_visit = 0;
  bit host_only_phase = 0;
  int host_only_meets = 0;
  always @(negedge clk) begin
    if (rst_n && dut.axil_all_write && dut.u_refresh.refresh_active_q) begin
      write_meets_visit++;
      if (host_only_phase) host_only_meets++;
    end
  end

  // HOST TO GENERATOR PULSES
  int tbg_starts = 0, tbg_clears = 0, tbg_aborts = 0;
  always @(negedge clk) begin
    if (rst_n) begin
      tbg_starts += int'(tbg_start);
      tbg_clears += int'(tbg_clear);
      tbg_aborts += int'(tbg_abort);
    end
  end

  // NOTHING ACCEPTED IN RESET
  int reset_cycles_checked = 0;
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_cycles_checked++;
      if (awready || wready || arready) fail("a channel is ready in reset");
    end
  end

  // CONFIGURATION UPSETS
  // The testbench flips bits of an operational copy through the copy's own write port, as a
  // single-event upset would, and keeps its own image of what the copies hold.
  string cfg_names[PASS_VISITS-1];

  initial begin
    string base_names[16] = '{
        "CTRL",
        "GUARD",
        "GAIN_MANUAL",
        "GAIN_LIMITS",
        "GAIN_REF",
        "AMP_LATENCY",
        "FRONT_FILTER",
        "ATTACK",
        "AGC_STEPS",
        "AGC_TIMES",
        "AGC_TARGET",
        "PREAMBLE_LO",
        "PREAMBLE_HI",
        "SOB_THRESHOLD",
        "SOB_SEARCH",
        "LOOP_MISC"
    };
    foreach (base_names[i]) cfg_names[i] = base_names[i];
    for (int r = 0; r < LOOP_GAIN_MODS * LOOP_CLASSES; r++) begin
      cfg_names[16+r] = $sformatf("LOOP_GAINS_%0d", r);
    end
  end

  localparam int TIME_ITEM = PASS_VISITS - 1;
  logic [31:0] copy_word[int];
  logic [TICK_W-1:0] copy_offset;
  logic [TICK_W-1:0] golden_offset;

  function automatic logic [31:0] cw(string name);
    return copy_word[addr_of(name)];
  endfunction

  function automatic jh_cfg_t pack_copy();
    jh_cfg_t c;
    logic [31:0] row;
    c = '0;
    c.datapath_reset = cw("CTRL") [0];
    c.front.agc_enable = cw("CTRL") [1];
    c.front.gain_manual = cw("GAIN_MANUAL") [9:0];
    c.front.gain_min = cw("GAIN_LIMITS") [9:0];
    c.front.gain_max = cw("GAIN_LIMITS") [25:16];
    c.front.gain_ref = cw("GAIN_REF") [9:0];
    c.front.amp_latency = cw("AMP_LATENCY") [5:0];
    c.front.dc_shift = cw("FRONT_FILTER") [4:0];
    c.front.window_log2 = cw("FRONT_FILTER") [12:8];
    c.front.attack_power = cw("ATTACK") [15:0];
    c.front.attack_clips = cw("ATTACK") [23:16];
    c.front.attack_step = cw("AGC_STEPS") [7:0];
    c.front.decay_step = cw("AGC_STEPS") [11:8];
    c.front.decay_interval = cw("AGC_TIMES") [15:0];
    c.front.hold_cycles = cw("AGC_TIMES") [31:16];
    c.front.target_power = cw("AGC_TARGET") [15:0];
    c.sob.preamble = {cw("PREAMBLE_HI"), cw("PREAMBLE_LO")};
    c.sob.threshold_low = cw("SOB_THRESHOLD") [15:0];
    c.sob.threshold_high = cw("SOB_THRESHOLD") [31:16];
    c.sob.search_steps = cw("SOB_SEARCH") [7:0];
    for (int m = 0; m < LOOP_GAIN_MODS; m++) begin
      for (int k = 0; k < LOOP_CLASSES; k++) begin
        row = cw(gains_name(m, k));
        c.loops.gains[m][k].carrier_kp = row[4:0];
        c.loops.gains[m][k].carrier_ki = row[12:8];
        c.loops.gains[m][k].timing_kp = row[20:16];
        c.loops.gains[m][k].timing_ki = row[28:24];
      end
    end
    c.loops.quad_shift = cw("LOOP_MISC") [4:0];
    c.loops.quad_enable = cw("LOOP_MISC") [8];
    c.loops.gain_shift = cw("LOOP_MISC") [20:16];
    c.plan.guard = cw("GUARD") [13:0];
    c.plan.time_offset = copy_offset;
    return c;
  endfunction

  task automatic sync_copy();
    foreach (cfg_names[i]) copy_word[addr_of(cfg_names[i])] = expected[addr_of(cfg_names[i])];
    golden_offset = plan_copy.time_offset;
    copy_offset   = golden_offset;
  endtask

  task automatic upset(int item);
    int a, b;
    @(negedge clk);
    if (item == TIME_ITEM) begin
      copy_offset[$urandom_range(TICK_W-1)] ^= 1'b1;
    end else begin
      a = addr_of(cfg_names[item]);
      do b = $urandom_range(31); while (!reg_mask[a][b] || (cfg_names[item] == "CTRL" && b == 0));
      copy_word[a][b] ^= 1'b1;
    end
    upset_value = pack_copy();
    case (GROUP_ORDER[item])
      "F": upset_front = 1;
      "S": upset_sob = 1;
      "L": upset_loops = 1;
      default: upset_plan = 1;
    endcase
    @(negedge clk);
    upset_front = 0;
    upset_sob   = 0;
    upset_loops = 0;
    upset_plan  = 0;
  endtask

  function automatic logic [31:0] item_addr(int item);
    return item == TIME_ITEM ? 32'h024 : 32'(addr_of(cfg_names[item]));
  endfunction

  task automatic read_value(string name, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(18'(addr_of(name)), data, resp);
    if (resp !== OKAY) fail($sformatf("read of %s answered %0d", name, resp));
  endtask

  // Every write of a read-write register is taken, with its strobe.
  task automatic write_rw(int addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] bits;
    bits = strb_bits(strb) & reg_mask[addr];
    write_expect(18'(addr), data, strb, OKAY);
    expected[addr] = (expected[addr] & ~bits) | (data & bits);
  endtask

  task automatic write_reg(string name, logic [31:0] value);
    write_expect(18'(addr_of(name)), value, 4'hF, OKAY);
    expected[addr_of(name)] = value & reg_mask[addr_of(name)];
  endtask

  task automatic set_refresh_period(int period);
    write_expect(18'(addr_of("REFRESH_PERIOD")), period, 4'hF, OKAY);
    expected[addr_of("REFRESH_PERIOD")] = period;
    if (period == 0) repeat (30) @(negedge clk);
  endtask

  task automatic check_readback();
    foreach (cfg_names[i])
      read_expect(18'(addr_of(cfg_names[i])), expected[addr_of(cfg_names[i])], OKAY);
    check_cfg();
  endtask

  // INTERRUPT SOURCES
  task automatic raise_irq(int source);
    case (source)
      0: report_status.lost_records = report_status.lost_records + 1;
      1: begin
        strobe_early = 0;
        @(negedge clk);
        strobe_early = 1;
      end
      2: out_status.bursts_dropped = out_status.bursts_dropped + 1;
      3: frame = frame + 1;
      4: begin
        sync_copy();
        upset($urandom_range(TIME_ITEM));
        set_refresh_period(3);
        repeat (40) @(negedge clk);
        set_refresh_period(0);
      end
      default: begin
        tbg_status.checked = 0;
        @(negedge clk);
        tbg_status.checked = 1;
      end
    endcase
    repeat (3) @(negedge clk);
  endtask

  // READS THAT MEET WRITES
  // Handshakes are counted at the rising edge, where the channels are sampled.
  int bus_cycle = 0;
  int ar_taken_cycle = -1, aw_taken_cycle = -1, w_taken_cycle = -1;
  int ar_taken_count = 0;
  int arready_behind_response = 0;
  always @(posedge clk) begin
    bus_cycle++;
    if (rst_n) begin
      if (arvalid && arready) begin
        ar_taken_cycle = bus_cycle;
        ar_taken_count++;
      end
      if (awvalid && awready) aw_taken_cycle = bus_cycle;
      if (wvalid && wready) w_taken_cycle = bus_cycle;
      if (rvalid && arready) arready_behind_response++;
    end
  end

  // A read and a write of addr are presented in one cycle. With first_waits an earlier read of
  // addr holds its response for 15 cycles around them, and with release_together its response
  // is taken in that same cycle. No read address may be taken while a response is valid. The
  // read must see the value before the write if both are taken in one cycle, and the written
  // value if the write was taken first.
  task automatic read_meets_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] old_value,
                                  logic [31:0] write_value, logic [3:0] strb, bit first_waits,
                                  bit release_together, string label);
    logic [31:0] first_data, second_data, new_value;
    logic [1:0] first_resp, second_resp, write_resp;
    int behind_before;
    int write_cycle;
    new_value = (old_value & ~strb_bits(strb)) | (write_value & strb_bits(strb));
    behind_before = arready_behind_response;
    first_data = old_value;
    first_resp = OKAY;

    // first read, its response held
    if (first_waits) begin
      drive_ar(addr, 0);
      while (!rvalid) @(negedge clk);
      repeat (3) @(negedge clk);
    end

    fork
      drive_ar(addr, 0);
      drive_aw(addr, 0);
      drive_w(write_value, strb, 0);
      begin
        if (first_waits) begin
          repeat (release_together ? 0 : 12) @(negedge clk);
          rready = 1;
          #1 first_data = rdata;
          first_resp = rresp;
          @(negedge clk);
          rready = 0;
        end
        take_r(second_data, second_resp);
      end
      take_b(write_resp);
    join

    write_cycle = aw_taken_cycle > w_taken_cycle ? aw_taken_cycle : w_taken_cycle;
    if (first_data !== old_value || first_resp !== OKAY)
      fail($sformatf("%s: first read returned 0x%08x, expected 0x%08x", label, first_data, old_value
           ));
    if (write_resp !== OKAY || second_resp !== OKAY) fail($sformatf("%s: SLVERR", label));
    if (arready_behind_response != behind_before)
      fail($sformatf("%s: read address taken while a read response waited", label));
    if (!first_waits && ar_taken_cycle != write_cycle)
      fail($sformatf(
           "%s: read taken in cycle %0d and write in cycle %0d, not together",
           label,
           ar_taken_cycle,
           write_cycle
           ));
    if (ar_taken_cycle < write_cycle) fail($sformatf("%s: read taken before the write", label));
    if (ar_taken_cycle == write_cycle && second_data !== old_value)
      fail($sformatf(
           "%s: read taken with the write returned 0x%08x, expected the old 0x%08x",
           label,
           second_data,
           old_value
           ));
    if (ar_taken_cycle > write_cycle && second_data !== new_value)
      fail($sformatf(
           "%s: read taken after the write returned 0x%08x, expected 0x%08x",
           label,
           second_data,
           new_value
           ));
    read_expect(addr, new_value, OKAY);
  endtask

  // TEST SEQUENCE
  logic [31:0] data, value;
  logic [1:0] resp, resp2;
  int a;
  int taken_writes;
  int holes[$] = '{
      'h0000C,
      'h0001C,
      'h00038,
      'h0003C,
      'h00070,
      'h00090,
      'h000A0,
      'h000AC,
      'h000B4,
      'h000D4,
      'h000E8,
      'h000FC,
      'h00110,
      'h0013C,
      'h0016C,
      'h0017C,
      'h001C8,
      'h001FC,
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
          write_rw(addr, $urandom, 4'hF);
          read_expect(18'(addr), expected[addr], OKAY);
        end
        // partial strobe
        write_rw(addr, $urandom, 4'b0101);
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
    tbg_status = {$urandom, $urandom, $urandom};
    set_refresh_period(0);
    foreach (reg_access[addr]) begin
      if (reg_access[addr] == ACC_RO) begin
        if (reg_name[addr].substr(0, 7) == "REFRESH_") begin
          axi_read(18'(addr), value, resp);
          write_expect(18'(addr), $urandom, 4'hF, OKAY);
          read_expect(18'(addr), value, OKAY);
        end else begin
          write_expect(18'(addr), $urandom, 4'hF, OKAY);
          read_expect(18'(addr), status_value(reg_name[addr]) & reg_mask[addr], OKAY);
        end
      end
    end
    tbg_status = '0;

    // holes
    foreach (holes[i]) begin
      if (reg_access.exists(holes[i])) $fatal(1, "hole list overlaps a register");
      write_expect(18'(holes[i]), $urandom, 4'hF, SLVERR);
      read_expect(18'(holes[i]), 32'd0, SLVERR);
    end
    check_cfg();

    // interrupts
    write_expect(18'(addr_of("IRQ_STATUS")), 32'h3F, 4'hF, OKAY);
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

    // read and write of one address in one cycle, with and without a waiting read response
    a = addr_of("TBG_PATTERN");
    write_rw(a, 32'd190, 4'hF);
    read_meets_write(18'(a), 32'd190, 32'd191, 4'hF, 1, 0,
                     "register read behind a waiting response");
    read_meets_write(18'(a), 32'd191, 32'd192, 4'hF, 1, 1, "register read as a response leaves");
    read_meets_write(18'(a), 32'd192, 32'd193, 4'hF, 0, 0, "register read beside a write");
    expected[a] = 32'd193 & reg_mask[a];
    a = 4 * 20;
    write_expect(18'h10000 + 18'(a), 32'd240, 4'hF, OKAY);
    read_meets_write(18'h10000 + 18'(a), 32'd240, 32'd241, 4'hF, 0, 0,
                     "window read beside a write");
    read_meets_write(18'h10000 + 18'(a), 32'd241, 32'h0000_AA42, 4'b0001, 0, 0,
                     "window read beside a partial write");
    read_meets_write(18'h10000 + 18'(a), 32'd66, 32'd243, 4'hF, 1, 0,
                     "window read behind a waiting response");
    if (win_mem[20] !== 32'd243) fail("plan entry 5 word 0 not written");

    // back-to-back reads with every response taken at once
    begin
      int first_count, first_cycle;
      ar_taken_cycle = -1;
      first_count = ar_taken_count;
      araddr = 18'(addr_of("ID"));
      arvalid = 1;
      rready = 1;
      first_cycle = -1;
      while (ar_taken_count - first_count < 16) begin
        @(negedge clk);
        if (first_cycle < 0 && ar_taken_cycle >= 0) first_cycle = ar_taken_cycle;
        if (rvalid && rdata !== 32'h4A48_0001) fail("back-to-back read returned the wrong value");
      end
      arvalid = 0;
      repeat (4) begin
        @(negedge clk);
        if (rvalid && rdata !== 32'h4A48_0001) fail("back-to-back read returned the wrong value");
      end
      rready = 0;
      $display("16 back-to-back reads taken in %0d cycles, one every %0.2f cycles",
               ar_taken_cycle - first_cycle + 1, real'(ar_taken_cycle - first_cycle) / 15.0);
      if (ar_taken_cycle - first_cycle > 3 * 15) fail("reads slower than one every three cycles");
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
    repeat (3) @(negedge clk);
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
    repeat (3) @(negedge clk);
    time_check_armed = 0;
    if (time_checks != 2) fail("host time offset did not change");

    // readback from the operational copies, and their refresh
    begin
      int items[$];
      int last_item;
      logic [31:0] fixes0, passes0, fixes1, passes1, value0;
      set_refresh_period(0);
      sync_copy();
      write_expect(18'(addr_of("IRQ_STATUS")), 32'h3F, 4'hF, OKAY);
      read_value("REFRESH_FIXES", fixes0);
      read_value("REFRESH_PASSES", passes0);
      // CTRL and the time offset are always among the upsets, with seven others
      for (int i = 1; i < TIME_ITEM; i++) items.push_back(i);
      items.shuffle();
      items = items[0:6];
      items.push_back(0);
      items.push_back(TIME_ITEM);
      last_item = 0;
      foreach (items[i]) begin
        upset(items[i]);
        if (items[i] > last_item) last_item = items[i];
      end
      foreach (cfg_names[i]) begin
        a = addr_of(cfg_names[i]);
        read_expect(18'(a), copy_word[a], OKAY);
      end
      if (plan_copy.time_offset !== copy_offset) fail("time offset upset not held");
      read_value("REFRESH_FIXES", value);
      if (value !== fixes0) fail("mismatches counted with the refresh stopped");

      monitor_period = 5;
      monitor_strict = 1;
      monitor_on = 1;
      set_refresh_period(5);
      while (runs_seen < 4) @(negedge clk);
      set_refresh_period(0);
      monitor_on = 0;
      read_value("REFRESH_FIXES", value);
      if (value !== fixes0 + 32'(items.size()))
        fail($sformatf("%0d mismatches counted, %0d upsets", value - fixes0, items.size()));
      read_value("REFRESH_PASSES", value);
      if (value < passes0 + 4) fail("fewer passes counted than seen");
      read_expect(18'(addr_of("REFRESH_LAST")), item_addr(last_item), OKAY);
      read_expect(18'(addr_of("IRQ_STATUS")), 32'h10, OKAY);
      check_readback();
      if (plan_copy.time_offset !== golden_offset) fail("time offset copy not restored");

      // host writes meeting refresh visits
      read_value("REFRESH_FIXES", fixes1);
      read_value("REFRESH_PASSES", passes1);
      copy_write_cycles = 0;
      monitor_strict = 0;
      monitor_on = 1;
      set_refresh_period(1);
      taken_writes = 0;
      for (int k = 0; k < 60; k++) begin
        a = addr_of(cfg_names[$urandom_range(1, TIME_ITEM-1)]);
        write_rw(a, $urandom, 4'hF);
        taken_writes++;
        if ($urandom_range(1)) read_expect(18'(a), expected[a], OKAY);
      end
      set_refresh_period(0);
      monitor_on = 0;
      read_value("REFRESH_FIXES", value);
      if (value !== fixes1) fail("a host write beside a refresh visit was counted as a mismatch");
      read_value("REFRESH_PASSES", value0);
      if (copy_write_cycles != PASS_VISITS * int'(value0 - passes1) + taken_writes)
        fail($sformatf(
             "%0d copy writes for %0d passes and %0d host writes",
             copy_write_cycles,
             value0 - passes1,
             taken_writes
             ));
      if (write_meets_visit == 0) fail("no host write met a refresh visit");
      check_readback();

      // writes to registers without an operational copy hold off no visit
      monitor_strict = 1;
      monitor_gaps = 0;
      monitor_on = 1;
      set_refresh_period(3);
      host_only_phase = 1;
      for (int k = 0; k < 40; k++) begin
        a = addr_of(k % 2 == 0 ? "REFRESH_PERIOD" : "IRQ_ENABLE");
        write_rw(a, expected[a], 4'hF);
      end
      host_only_phase = 0;
      set_refresh_period(0);
      repeat (10) @(negedge clk);
      monitor_on = 0;
      monitor_strict = 0;
      monitor_gaps = 1;
      if (host_only_meets == 0) fail("no write to a register without a copy met a refresh visit");

      // the refresh runs on while the datapath reset is set
      write_expect(18'(addr_of("CTRL")), expected[addr_of("CTRL")] | 32'h1, 4'hF, OKAY);
      expected[addr_of("CTRL")] |= 32'h1;
      sync_copy();
      upset(3);
      read_value("REFRESH_FIXES", fixes1);
      read_value("REFRESH_PASSES", passes1);
      set_refresh_period(4);
      repeat (120) @(negedge clk);
      set_refresh_period(0);
      read_value("REFRESH_PASSES", value);
      if (value < passes1 + 3) fail("refresh stopped under the datapath reset");
      read_value("REFRESH_FIXES", value);
      if (value !== fixes1 + 1) fail("upset under the datapath reset not corrected once");
      read_expect(18'(addr_of("REFRESH_LAST")), item_addr(3), OKAY);
      check_readback();
      write_expect(18'(addr_of("CTRL")), expected[addr_of("CTRL")] & ~32'h1, 4'hF, OKAY);
      expected[addr_of("CTRL")] &= ~32'h1;
      check_cfg();
    end

    // every interrupt source: raised, masked, unmasked, cleared
    write_expect(18'(addr_of("IRQ_STATUS")), 32'h3F, 4'hF, OKAY);
    for (int source = 0; source < 6; source++) begin
      logic [31:0] bit_value;
      bit_value = 32'h1 << source;
      write_expect(18'(addr_of("IRQ_ENABLE")), bit_value, 4'hF, OKAY);
      expected[addr_of("IRQ_ENABLE")] = bit_value;
      raise_irq((source + 1) % 6);
      if (irq !== 1'b0) fail($sformatf("irq for source %0d raised by another", source));
      write_expect(18'(addr_of("IRQ_STATUS")), 32'h3F, 4'hF, OKAY);
      raise_irq(source);
      if (irq !== 1'b1) fail($sformatf("irq low with source %0d pending", source));
      read_expect(18'(addr_of("IRQ_STATUS")), bit_value, OKAY);
      write_expect(18'(addr_of("IRQ_ENABLE")), 32'h0, 4'hF, OKAY);
      repeat (2) @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq high with source %0d masked", source));
      read_expect(18'(addr_of("IRQ_STATUS")), bit_value, OKAY);
      write_expect(18'(addr_of("IRQ_ENABLE")), bit_value, 4'hF, OKAY);
      repeat (2) @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("irq low with source %0d unmasked", source));
      write_expect(18'(addr_of("IRQ_STATUS")), bit_value, 4'hF, OKAY);
      repeat (2) @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq high after source %0d was cleared", source));
      read_expect(18'(addr_of("IRQ_STATUS")), 32'h0, OKAY);
    end
    write_expect(18'(addr_of("IRQ_ENABLE")), 32'h0, 4'hF, OKAY);
    expected[addr_of("IRQ_ENABLE")] = 0;
    tbg_status = '0;

    // generator settings, start, refusal and abort
    begin
      logic [47:0] start_host;
      int starts0, clears0, aborts0;
      start_host = {$urandom, $urandom};
      write_reg("TBG_START_LO", start_host[31:0]);
      write_reg("TBG_START_HI", 32'(start_host[47:32]));
      write_reg("TBG_FORMAT", 32'h8502_0200);
      write_reg("TBG_OFFSET", 32'hFFF0_1234);
      write_reg("TBG_LEVEL", 32'h0000_0321);
      write_reg("TBG_PATTERN", 32'hC0FF_EE01);
      write_reg("TBG_FLIP", 32'h8000_0421);
      starts0 = tbg_starts;
      clears0 = tbg_clears;
      aborts0 = tbg_aborts;
      write_expect(18'(addr_of("TBG_CTRL")), 32'h1, 4'hF, OKAY);
      repeat (2) @(negedge clk);
      if (tbg_starts != starts0 + 1 || tbg_clears != clears0 + 1)
        fail("START did not clear and arm the generator once");
      if (tbg_burst.start_tick !== start_host - plan_copy.time_offset
          || tbg_burst.length !== 13'h200 || tbg_burst.rate !== RATE_8M
          || tbg_burst.modulation !== MOD_QPSK || tbg_burst.bin !== 5
          || tbg_burst.fixed !== 1'b1 || tbg_burst.offset !== 32'hFFF0_1234
          || tbg_burst.level !== 16'h0321 || tbg_burst.pattern !== 32'hC0FF_EE01
          || tbg_burst.flip !== 32'h8000_0421
          || tbg_burst.preamble !== {expected[addr_of(
              "PREAMBLE_HI"
          )], expected[addr_of(
              "PREAMBLE_LO"
          )]})
        fail("burst settings not taken at START");
      write_reg("TBG_FLIP", 32'h0000_0001);
      repeat (2) @(negedge clk);
      if (tbg_burst.flip !== 32'h8000_0421) fail("a TBG_FLIP write changed the burst in hand");
      tbg_rejected_expect = 0;
      read_expect(18'(addr_of("TBG_STATUS")), status_value("TBG_STATUS"), OKAY);

      // 8PSK and 16QAM taken with their modulation code
      for (int m = 1; m < 3; m++) begin
        logic [31:0] format;
        format = 32'h0301_0000 | (32'(m) << 20) | 32'(128 + m * 100);
        write_reg("TBG_FORMAT", format);
        starts0 = tbg_starts;
        clears0 = tbg_clears;
        write_expect(18'(addr_of("TBG_CTRL")), 32'h1, 4'hF, OKAY);
        repeat (2) @(negedge clk);
        if (tbg_starts != starts0 + 1 || tbg_clears != clears0 + 1)
          fail($sformatf("format 0x%08x refused", format));
        if (tbg_burst.modulation !== jh_mod_e'(m) || tbg_burst.length !== 13'(128 + m * 100)
            || tbg_burst.rate !== RATE_4M || tbg_burst.bin !== 3)
          fail($sformatf("format 0x%08x not passed on", format));
        tbg_rejected_expect = 0;
        read_expect(18'(addr_of("TBG_STATUS")), status_value("TBG_STATUS"), OKAY);
      end

      // reserved modulation and lengths out of range
      for (int i = 0; i < 4; i++) begin
        logic [31:0] format;
        format = i == 0 ? 32'h0033_0200 : i == 1 ? 32'h8034_1000 : i == 2 ? 32'h0003_007F
            : 32'h0003_1001;
        write_reg("TBG_FORMAT", format);
        starts0 = tbg_starts;
        clears0 = tbg_clears;
        write_expect(18'(addr_of("TBG_CTRL")), 32'h1, 4'hF, OKAY);
        repeat (2) @(negedge clk);
        if (tbg_starts != starts0 || tbg_clears != clears0 + 1)
          fail($sformatf("format 0x%08x not refused", format));
        tbg_rejected_expect = 1;
        read_expect(18'(addr_of("TBG_STATUS")), status_value("TBG_STATUS"), OKAY);
      end
      write_reg("TBG_FORMAT", 32'h0003_1000);

      // busy generator
      for (int k = 0; k < 2; k++) begin
        tbg_status.armed = k == 0;
        tbg_status.sending = k == 1;
        starts0 = tbg_starts;
        clears0 = tbg_clears;
        write_expect(18'(addr_of("TBG_CTRL")), 32'h1, 4'hF, SLVERR);
        repeat (2) @(negedge clk);
        if (tbg_starts != starts0 || tbg_clears != clears0) fail("START while busy acted");
        read_expect(18'(addr_of("TBG_STATUS")), status_value("TBG_STATUS"), OKAY);
        aborts0 = tbg_aborts;
        write_expect(18'(addr_of("TBG_CTRL")), 32'h3, 4'hF, OKAY);
        repeat (2) @(negedge clk);
        if (tbg_starts != starts0 || tbg_aborts != aborts0 + 1)
          fail("START with ABORT did not abort alone");
      end
      tbg_status = '0;
      starts0 = tbg_starts;
      write_expect(18'(addr_of("TBG_CTRL")), 32'h1, 4'hF, OKAY);
      repeat (2) @(negedge clk);
      if (tbg_starts != starts0 + 1 || tbg_burst.length !== 13'h1000) fail("longest burst refused");
      tbg_rejected_expect = 0;
      read_expect(18'(addr_of("TBG_CTRL")), 32'h0, OKAY);
    end

    // unmapped, read-only and protected writes change nothing
    set_refresh_period(0);
    copy_write_cycles = 0;
    monitor_strict = 0;
    monitor_on = 1;
    foreach (holes[i]) write_expect(18'(holes[i]), $urandom, 4'hF, SLVERR);
    foreach (reg_access[addr]) begin
      if (reg_access[addr] == ACC_RO) write_expect(18'(addr), $urandom, 4'hF, OKAY);
    end
    monitor_on = 0;
    if (copy_write_cycles != 0) fail("an unmapped or read-only write reached a copy");
    foreach (reg_access[addr]) begin
      if (reg_access[addr] == ACC_RW && !(reg_name[addr] inside {"TIME_LO", "TIME_HI"}))
        read_expect(18'(addr), expected[addr], OKAY);
    end
    check_cfg();

    // LOOP_GAINS rows: distinct values read back from the loops' copy, then one corrupted row
    // found and rewritten by a refresh pass
    begin
      int row;
      logic [31:0] fixes0;
      set_refresh_period(0);
      for (int r = 0; r < LOOP_GAIN_MODS * LOOP_CLASSES; r++) begin
        write_reg($sformatf("LOOP_GAINS_%0d", r), {
                  3'd5, 5'(r), 3'd6, 5'(r + 8), 3'd7, 5'(31 - r), 3'd1, 5'(r + 1)});
      end
      for (int r = 0; r < LOOP_GAIN_MODS * LOOP_CLASSES; r++) begin
        a = addr_of($sformatf("LOOP_GAINS_%0d", r));
        if (a != 'h180 + 4 * r) fail($sformatf("LOOP_GAINS row %0d at 0x%05x", r, a));
        read_expect(18'(a), expected[a], OKAY);
      end
      check_cfg();
      for (int k = 0; k < 3; k++) begin
        row = k == 0 ? 0 : k == 1 ? LOOP_GAIN_MODS * LOOP_CLASSES - 1 :
            $urandom_range(1, LOOP_GAIN_MODS * LOOP_CLASSES - 2);
        sync_copy();
        read_value("REFRESH_FIXES", fixes0);
        upset(16 + row);
        a = addr_of($sformatf("LOOP_GAINS_%0d", row));
        read_expect(18'(a), copy_word[a], OKAY);
        if (copy_word[a] === expected[a]) fail("upset left the row as it was");
        monitor_period = 7;
        monitor_strict = 1;
        monitor_on = 1;
        set_refresh_period(7);
        while (runs_seen < 1) @(negedge clk);
        set_refresh_period(0);
        monitor_on = 0;
        read_value("REFRESH_FIXES", value);
        if (value !== fixes0 + 1)
          fail($sformatf("row %0d upset counted %0d times", row, value - fixes0));
        read_expect(18'(addr_of("REFRESH_LAST")), 32'h180 + 32'(4 * row), OKAY);
        read_expect(18'(a), expected[a], OKAY);
        check_cfg();
      end
    end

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
