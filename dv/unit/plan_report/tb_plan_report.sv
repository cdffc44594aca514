// Testbench of the plan and report units against vectors from the control model.
module tb_plan_report
  import jh_pkg::*;
#(
    parameter logic [TICK_W-1:0] TICK_RESET = '0,
    parameter int NUM_SLOTS = RECORD_SLOTS
);

  localparam int OP_STROBE = 1;
  localparam int OP_WRITE = 2;
  localparam int OP_COMMIT = 3;
  localparam int OP_READ = 4;
  localparam int OP_DP = 5;
  localparam int OP_GUARD = 6;
  localparam int OP_READY = 7;
  localparam int OP_SEARCH = 8;
  localparam int OP_END = 9;
  localparam int SOB_DELAY = 30;
  localparam int ACQ_DELAY = 40;
  localparam int LOOPS_DELAY = 50;
  localparam int DEMAP_DELAY = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT SIGNALS
  logic dp_reset_bit;
  logic dp_rst_data_n;
  logic dp_hold;
  logic frame_strobe;
  jh_cfg_plan_t plan_cfg;
  logic [7:0] search;
  jh_cfg_t all_cfg;
  logic win_valid;
  jh_plan_win_req_t win_req;
  logic win_rsp_valid;
  jh_plan_win_rsp_t win_rsp;
  jh_plan_status_t plan_status;
  logic [TICK_W-1:0] tick;
  logic arm_valid;
  jh_arm_t arm;
  logic release_valid;
  logic [CTX_W-1:0] release_ctx;
  logic sched_valid;
  jh_sched_t sched;
  logic slot_valid;
  logic [NUM_PIPES-1:0] sob_valid;
  jh_outcome_t [NUM_PIPES-1:0] sob_outcome;
  logic acq_valid;
  jh_acq_result_t acq_result;
  logic [NUM_PIPES-1:0] loops_valid;
  jh_loop_end_t [NUM_PIPES-1:0] loops_end;
  logic [NUM_LANES-1:0] demap_valid;
  jh_demap_end_t [NUM_LANES-1:0] demap_end;
  logic out_valid;
  jh_reserve_t out_reserve;
  jh_report_status_t report_status;
  logic rec_tvalid;
  logic rec_tready;
  logic [AXIS_W-1:0] rec_tdata;
  logic rec_tlast;

  jh_rst_sync_request u_dp_rst_sync (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .rst_request(dp_reset_bit),
      .rst_out_n  (),  // plan and report take only the hold bit
      .rst_data_n (dp_rst_data_n)
  );

  // formed as the top forms it
  assign dp_hold = dp_reset_bit || !dp_rst_data_n;

  jh_plan #(
      .TICK_RESET(TICK_RESET),
      .NUM_SLOTS (NUM_SLOTS)
  ) u_plan (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dp_hold                (dp_hold),
      .frame_plan_strobe      (frame_strobe),
      .host_plan_cfg          (plan_cfg),
      .host_plan_search       (search),
      .host_plan_win_valid    (win_valid),
      .host_plan_win_req      (win_req),
      .plan_host_win_valid    (win_rsp_valid),
      .plan_host_win_rsp      (win_rsp),
      .plan_host_status       (plan_status),
      .plan_all_tick          (tick),
      .plan_all_arm_valid     (arm_valid),
      .plan_all_arm           (arm),
      .plan_all_release_valid (release_valid),
      .plan_all_release_ctx   (release_ctx),
      .plan_report_sched_valid(sched_valid),
      .plan_report_sched      (sched),
      .report_plan_slot_valid (slot_valid)
  );

  jh_report #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_report (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_report_dp_reset   (dp_reset_bit),
      .dp_hold                (dp_hold),
      .plan_report_sched_valid(sched_valid),
      .plan_report_sched      (sched),
      .plan_all_tick          (tick),
      .sob_all_outcome_valid  (sob_valid),
      .sob_all_outcome        (sob_outcome),
      .acq_all_valid          (acq_valid),
      .acq_all_result         (acq_result),
      .loops_report_valid     (loops_valid),
      .loops_report_end       (loops_end),
      .demap_report_valid     (demap_valid),
      .demap_report_end       (demap_end),
      .out_report_valid       (out_valid),
      .out_report_reserve     (out_reserve),
      .plan_all_release_valid (release_valid),
      .plan_all_release_ctx   (release_ctx),
      .report_plan_slot_valid (slot_valid),
      .report_host_status     (report_status),
      .m_axis_rec_tvalid      (rec_tvalid),
      .m_axis_rec_tready      (rec_tready),
      .m_axis_rec_tdata       (rec_tdata),
      .m_axis_rec_tlast       (rec_tlast)
  );

  always_comb begin
    all_cfg = '0;
    all_cfg.plan = plan_cfg;
    all_cfg.sob.search_steps = search;
  end

  // CONTROL PROPERTIES ON THE UNIT PAIR
  jh_control_checker u_checker (
      .clk                    (clk),
      .sys_rst_n              (rst_n),
      .frame_strobe           (frame_strobe),
      .host_plan_win_valid    (win_valid),
      .host_plan_win_req      (win_req),
      .plan_host_win_valid    (win_rsp_valid),
      .plan_host_win_rsp      (win_rsp),
      .plan_host_status       (plan_status),
      .plan_all_arm_valid     (arm_valid),
      .plan_all_arm           (arm),
      .plan_all_release_valid (release_valid),
      .plan_all_release_ctx   (release_ctx),
      .plan_report_sched_valid(sched_valid),
      .plan_report_sched      (sched),
      .plan_all_tick          (tick),
      .host_all_dp_reset      (all_cfg.datapath_reset),
      .sob_cfg_copy           (all_cfg.sob),
      .out_ctx_active         ('0),
      .report_host_status     (report_status),
      .sob_all_outcome_valid  (sob_valid),
      .sob_all_outcome        (sob_outcome),
      .acq_all_valid          (acq_valid),
      .acq_all_result         (acq_result),
      .loops_report_valid     (loops_valid),
      .loops_report_end       (loops_end),
      .demap_report_valid     (demap_valid),
      .demap_report_end       (demap_end),
      .out_report_valid       (out_valid),
      .out_report_reserve     (out_reserve),
      .m_axis_rec_tvalid      (rec_tvalid),
      .m_axis_rec_tready      (rec_tready),
      .m_axis_rec_tdata       (rec_tdata),
      .m_axis_rec_tlast       (rec_tlast),
      .m_axis_llr_tvalid      (1'b0),
      .m_axis_llr_tready      (1'b1),
      .m_axis_llr_tdata       ('0),
      .m_axis_llr_tkeep       ('0),
      .m_axis_llr_tlast       (1'b0),
      .m_axis_llr_tuser       (1'b0)
  );

  // STUB MEASUREMENTS, the same function as the model's
  typedef struct {
    bit detected;
    bit dropped;
    int arrival;
    int freq;
    int power;
    int esn0;
  } meas_t;

  function automatic meas_t stub_measurements(int unsigned frame, int unsigned index);
    meas_t r;
    longint unsigned h;
    longint unsigned f;
    h = (longint'(frame) * 7919 + longint'(index) * 104729) & 64'hFFFF_FFFF;
    r.detected = (h % 5) != 0;
    r.dropped = (h % 7) == 3;
    r.arrival = int'((h >> 3) & 64'h3FFF) - 'h2000;
    f = (h * 64'd2654435761) & 64'hFFFF_FFFF;
    r.freq = int'(f[31:0]);
    r.power = int'((h >> 5) & 64'h7FF) - 'h400;
    r.esn0 = int'((h >> 7) & 64'h3FF) - 'h80;
    return r;
  endfunction

  // STIMULUS FILES
  string outdir;
  int stim_fd;
  int cycle;
  int end_cycle;
  int errors;
  int next_cycle;
  int next_op;
  logic [63:0] next_a;
  logic [63:0] next_b;
  logic [63:0] next_c;
  logic [63:0] next_d;
  bit stim_done;

  task automatic read_next();
    int n;
    n = $fscanf(stim_fd, "%d %d %h %h %h %h\n", next_cycle, next_op, next_a, next_b, next_c,
                next_d);
    if (n != 6) begin
      stim_done = 1'b1;
    end
  endtask

  // expected window responses, arms and records
  int win_fd;
  int arm_fd;
  int rec_fd;
  int rel_fd;
  int drain_fd;  // cycles at which STATUS bit 4 changes
  int drain_next_cycle;
  int drain_next_value;
  bit drain_expected;
  int busy_fd;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // STUB EVENT QUEUES
  typedef struct {
    int due;
    logic [CTX_W-1:0] ctx;
    int frame;
    int index;
  } event_t;

  event_t reserve_q[$];
  event_t sob_q[$];
  event_t acq_q[$];
  event_t loops_q[$];
  event_t demap_q[$];

  // DRIVE AND CHECK
  bit trace;
  int records_seen;
  int records_expected;
  int lost_expected;
  int early_expected;

  initial begin
    trace = $test$plusargs("trace");
    if (!$value$plusargs("outdir=%s", outdir)) begin
      outdir = ".";
    end
    stim_fd = $fopen({outdir, "/stim.txt"}, "r");
    win_fd  = $fopen({outdir, "/window.txt"}, "r");
    arm_fd  = $fopen({outdir, "/arms.txt"}, "r");
    rec_fd  = $fopen({outdir, "/records.txt"}, "r");
    rel_fd  = $fopen({outdir, "/releases.txt"}, "r");
    drain_fd = $fopen({outdir, "/draining.txt"}, "r");
    busy_fd = $fopen({outdir, "/busy.txt"}, "r");
    begin
      int sum_fd;
      sum_fd = $fopen({outdir, "/summary.txt"}, "r");
      if (stim_fd == 0 || win_fd == 0 || arm_fd == 0 || rec_fd == 0 || rel_fd == 0 ||
          drain_fd == 0 || busy_fd == 0 || sum_fd == 0) begin
        $fatal(1, "missing vector files in %s", outdir);
      end
      void'($fscanf(sum_fd, "%d %d %d", records_expected, lost_expected, early_expected));
      $fclose(sum_fd);
    end
    errors = 0;
    records_seen = 0;
    stim_done = 1'b0;
    end_cycle = -1;
    dp_reset_bit = 1'b0;
    frame_strobe = 1'b0;
    plan_cfg = '0;
    search = 8'(8);
    win_valid = 1'b0;
    win_req = '0;
    rec_tready = 1'b1;
    sob_valid = '0;
    sob_outcome = '0;
    acq_valid = 1'b0;
    acq_result = '0;
    loops_valid = '0;
    loops_end = '0;
    demap_valid = '0;
    demap_end = '0;
    out_valid = 1'b0;
    out_reserve = '0;
    read_next();
    drain_expected = 1'b0;
    read_draining();
    read_busy();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    cycle = 0;
    forever begin
      drive_cycle();
      @(posedge clk);
      #1 cycle++;
      if (end_cycle >= 0 && cycle >= end_cycle) begin
        finish_test();
      end
    end
  end

  task automatic drive_cycle();
    frame_strobe = 1'b0;
    win_valid = 1'b0;
    win_req = '0;
    while (!stim_done && next_cycle == cycle) begin
      case (next_op)
        OP_STROBE: frame_strobe = 1'b1;
        OP_WRITE: begin
          win_valid = 1'b1;
          win_req.write = 1'b1;
          win_req.addr = PLAN_WIN_ADDR_W'({next_a[11:0], next_b[1:0]});
          win_req.wdata = next_c[31:0];
        end
        OP_COMMIT: begin
          win_valid = 1'b1;
          win_req.commit = 1'b1;
          win_req.wdata = next_a[31:0];
        end
        OP_READ: begin
          win_valid = 1'b1;
          win_req.addr = PLAN_WIN_ADDR_W'({next_a[11:0], next_b[1:0]});
        end
        OP_DP: dp_reset_bit = next_a[0];
        OP_GUARD: plan_cfg.guard = next_a[GUARD_W-1:0];
        OP_READY: rec_tready = next_a[0];
        OP_SEARCH: search = next_a[7:0];
        OP_END: end_cycle = cycle;
        default: $fatal(1, "bad stimulus op %0d", next_op);
      endcase
      read_next();
    end
    drive_stubs();
  endtask

  // Stub datapath: every armed context gets its events at fixed delays after the arm.
  task automatic drive_stubs();
    meas_t m;
    sob_valid   = '0;
    acq_valid   = 1'b0;
    loops_valid = '0;
    demap_valid = '0;
    out_valid   = 1'b0;
    if (reserve_q.size() > 0 && reserve_q[0].due == cycle) begin
      m = stub_measurements(reserve_q[0].frame, reserve_q[0].index);
      out_valid = 1'b1;
      out_reserve.ctx = reserve_q[0].ctx;
      out_reserve.dropped = m.dropped;
      void'(reserve_q.pop_front());
    end
    if (sob_q.size() > 0 && sob_q[0].due == cycle) begin
      m = stub_measurements(sob_q[0].frame, sob_q[0].index);
      sob_valid[sob_q[0].ctx[5:3]] = 1'b1;
      sob_outcome[sob_q[0].ctx[5:3]].ctx = sob_q[0].ctx;
      sob_outcome[sob_q[0].ctx[5:3]].detected = m.detected;
      void'(sob_q.pop_front());
    end
    if (acq_q.size() > 0 && acq_q[0].due == cycle) begin
      m = stub_measurements(acq_q[0].frame, acq_q[0].index);
      if (m.detected) begin
        acq_valid = 1'b1;
        acq_result = '0;
        acq_result.ctx = acq_q[0].ctx;
        acq_result.arrival = ARRIVAL_W'(m.arrival);
        acq_result.power = DB_W'(m.power);
      end
      void'(acq_q.pop_front());
    end
    if (loops_q.size() > 0 && loops_q[0].due == cycle) begin
      m = stub_measurements(loops_q[0].frame, loops_q[0].index);
      if (m.detected) begin
        loops_valid[loops_q[0].ctx[5:3]] = 1'b1;
        loops_end[loops_q[0].ctx[5:3]].ctx = loops_q[0].ctx;
        loops_end[loops_q[0].ctx[5:3]].freq_error = m.freq;
      end
      void'(loops_q.pop_front());
    end
    if (demap_q.size() > 0 && demap_q[0].due == cycle) begin
      m = stub_measurements(demap_q[0].frame, demap_q[0].index);
      if (m.detected) begin
        demap_valid[demap_q[0].ctx[5:4]] = 1'b1;
        demap_end[demap_q[0].ctx[5:4]].ctx = demap_q[0].ctx;
        demap_end[demap_q[0].ctx[5:4]].esn0 = DB_W'(m.esn0);
      end
      void'(demap_q.pop_front());
    end
  endtask

  // CONTEXTS HELD
  // The model's mask from each change on, compared in every cycle.
  logic [NUM_CTX-1:0] busy_expected = '0;
  int busy_next_cycle;
  logic [NUM_CTX-1:0] busy_next_mask;
  int busy_checks = 0;

  task automatic read_busy();
    if ($fscanf(busy_fd, "%d %h\n", busy_next_cycle, busy_next_mask) != 2) begin
      busy_next_cycle = -1;
    end
  endtask

  task automatic check_busy();
    while (busy_next_cycle >= 0 && busy_next_cycle <= cycle) begin
      busy_expected = busy_next_mask;
      read_busy();
    end
    busy_checks++;
    if (plan_status.ctx_busy != busy_expected) begin
      fail($sformatf("contexts held %h, expected %h", plan_status.ctx_busy, busy_expected));
    end
  endtask

  // MONITORS
  always @(posedge clk) begin
    if (rst_n) begin
      check_window();
      check_arm();
      check_release();
      check_record();
      check_draining();
      check_busy();
    end
  end

  task automatic read_draining();
    if ($fscanf(drain_fd, "%d %d\n", drain_next_cycle, drain_next_value) != 2) begin
      drain_next_cycle = -1;
    end
  endtask

  task automatic check_draining();
    if (drain_next_cycle == cycle) begin
      drain_expected = drain_next_value != 0;
      read_draining();
    end
    if (plan_status.draining != drain_expected) begin
      fail($sformatf("draining %0d, expected %0d", plan_status.draining, drain_expected));
    end
  endtask

  task automatic check_window();
    int exp_cycle;
    int exp_err;
    logic [31:0] exp_data;
    if (win_rsp_valid) begin
      if ($fscanf(win_fd, "%d %d %h\n", exp_cycle, exp_err, exp_data) != 3) begin
        fail("unexpected window response");
      end else if (exp_cycle != cycle || exp_err != int'(win_rsp.error) ||
                   exp_data != win_rsp.rdata) begin
        fail($sformatf(
             "window response err %0d data %h, expected cycle %0d err %0d data %h",
             win_rsp.error,
             win_rsp.rdata,
             exp_cycle,
             exp_err,
             exp_data
             ));
      end
    end
  endtask

  task automatic check_arm();
    int exp_cycle;
    int exp_ctx;
    int exp_frame;
    int exp_index;
    logic [TICK_W-1:0] exp_sched;
    logic [TICK_W-1:0] exp_open;
    logic [TICK_W-1:0] exp_close;
    event_t ev;
    if (sched_valid && trace) begin
      $display("%8d sched frame %0d index %0d to %0d ctx %0d status %0d due %h", cycle, sched.frame,
               sched.index, sched.last_index, sched.ctx, sched.status, sched.due_tick);
    end
    if (arm_valid && trace) begin
      $display("%8d arm frame %0d index %0d ctx %0d", cycle, arm.frame, arm.index, arm.ctx);
    end
    if (arm_valid) begin
      if ($fscanf(
              arm_fd,
              "%d %d %d %d %h %h %h\n",
              exp_cycle,
              exp_ctx,
              exp_frame,
              exp_index,
              exp_sched,
              exp_open,
              exp_close
          ) != 7) begin
        fail("unexpected arm");
      end else if (exp_cycle != cycle || exp_ctx != int'(arm.ctx) ||
                   exp_frame != int'(arm.frame) || exp_index != int'(arm.index) ||
                   exp_sched != arm.sched_tick || exp_open != arm.open_tick ||
                   exp_close != arm.close_tick) begin
        fail($sformatf(
             {
               "arm ctx %0d frame %0d index %0d sched %h open %h close %h, expected",
               " cycle %0d ctx %0d frame %0d index %0d sched %h open %h close %h"
             },
             arm.ctx,
             arm.frame,
             arm.index,
             arm.sched_tick,
             arm.open_tick,
             arm.close_tick,
             exp_cycle,
             exp_ctx,
             exp_frame,
             exp_index,
             exp_sched,
             exp_open,
             exp_close
             ));
      end
      ev.ctx   = arm.ctx;
      ev.frame = int'(arm.frame);
      ev.index = int'(arm.index);
      ev.due   = cycle + 1 + OUT_RESERVE_LATENCY;
      reserve_q.push_back(ev);
      ev.due = cycle + 1 + SOB_DELAY;
      sob_q.push_back(ev);
      ev.due = cycle + 1 + ACQ_DELAY;
      acq_q.push_back(ev);
      ev.due = cycle + 1 + LOOPS_DELAY;
      loops_q.push_back(ev);
      ev.due = cycle + 1 + DEMAP_DELAY;
      demap_q.push_back(ev);
    end
  endtask

  task automatic check_release();
    int exp_cycle;
    int exp_ctx;
    if (release_valid && trace) begin
      $display("%8d release ctx %0d", cycle, release_ctx);
    end
    if (release_valid) begin
      if ($fscanf(rel_fd, "%d %d\n", exp_cycle, exp_ctx) != 2) begin
        fail($sformatf("unexpected release of context %0d", release_ctx));
      end else if (exp_cycle != cycle || exp_ctx != int'(release_ctx)) begin
        fail($sformatf(
             "release of context %0d, expected context %0d in cycle %0d",
             release_ctx,
             exp_ctx,
             exp_cycle
             ));
      end
    end
  endtask

  task automatic check_record();
    int exp_cycle;
    logic [127:0] exp_word;
    int exp_ctx;
    int exp_check;
    if (rec_tvalid && !rec_tlast) begin
      fail("record beat without tlast");
    end
    if (rec_tvalid && rec_tready) begin
      records_seen++;
      if (trace) begin
        $display("%8d record frame %0d index %0d ctx %0d status %0d", cycle, rec_tdata[126:111],
                 rec_tdata[110:99], rec_tdata[98:93], rec_tdata[92:89]);
      end
      if ($fscanf(rec_fd, "%d %h %d %d\n", exp_cycle, exp_word, exp_ctx, exp_check) != 4) begin
        fail($sformatf("unexpected record %h", rec_tdata));
      end else begin
        if (exp_word != rec_tdata) begin
          fail($sformatf("record %h, expected %h (due cycle %0d)", rec_tdata, exp_word, exp_cycle));
        end
        if (exp_check != 0 && exp_cycle != cycle) begin
          fail($sformatf("record %h left in cycle %0d, expected %0d", rec_tdata, cycle, exp_cycle));
        end
        if (exp_ctx >= 0 && exp_ctx != int'(rec_tdata[98:93])) begin
          fail($sformatf("record %h carries the wrong context", rec_tdata));
        end
      end
    end
  endtask

  task automatic finish_test();
    int dummy;
    logic [127:0] word;
    if ($fscanf(rec_fd, "%d %h", dummy, word) == 2) begin
      fail($sformatf("record %h never came", word));
    end
    if ($fscanf(arm_fd, "%d", dummy) == 1) begin
      fail("an expected arm never came");
    end
    if ($fscanf(rel_fd, "%d", dummy) == 1) begin
      fail("an expected release never came");
    end
    if (drain_next_cycle >= 0) begin
      fail($sformatf("draining never changed in cycle %0d", drain_next_cycle));
    end
    if (records_seen != records_expected) begin
      fail($sformatf("%0d records, expected %0d", records_seen, records_expected));
    end
    if (int'(report_status.lost_records) != lost_expected ||
        report_status.overflow != (lost_expected != 0)) begin
      fail($sformatf(
           "lost %0d overflow %0d, expected %0d",
           report_status.lost_records,
           report_status.overflow,
           lost_expected
           ));
    end
    if (int'(plan_status.strobe_early) != early_expected) begin
      fail("early strobe flag");
    end
    if (report_status.records_sent != 32'(records_expected)) begin
      fail("records sent count");
    end
    if (plan_status.ctx_busy != '0) begin
      fail("contexts still held at the end");
    end
    if (busy_checks < cycle) begin
      fail($sformatf("contexts held checked in %0d of %0d cycles", busy_checks, cycle));
    end
    if (errors == 0) begin
      $display("TEST PASSED (%0d records, %0d lost)", records_seen, report_status.lost_records);
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  endtask

endmodule
