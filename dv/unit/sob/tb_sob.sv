// Start-of-burst search testbench, driven and checked from the model's files.
module tb_sob;
  import jh_pkg::*;

  localparam int MAX_KEYS = 1024;
  localparam int ON_VALUES = 16;
  localparam int SUM_VALUES = 2 * ON_VALUES;

  logic                           clk = 1'b0;
  logic                           rst_n;

  logic           [NUM_PIPES-1:0] select_all_valid;
  jh_sel_sample_t [NUM_PIPES-1:0] select_all_sample;
  logic                           plan_all_arm_valid;
  jh_arm_t                        plan_all_arm;
  logic                           plan_all_release_valid;
  logic           [    CTX_W-1:0] plan_all_release_ctx;
  jh_cfg_sob_t                    host_sob_cfg;
  logic           [NUM_PIPES-1:0] sob_acq_valid;
  jh_sob_acq_t    [NUM_PIPES-1:0] sob_acq_sums;
  logic           [NUM_PIPES-1:0] acq_sob_ready;
  logic           [NUM_PIPES-1:0] sob_all_outcome_valid;
  jh_outcome_t    [NUM_PIPES-1:0] sob_all_outcome;

  jh_sob dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .select_all_valid      (select_all_valid),
      .select_all_sample     (select_all_sample),
      .plan_all_arm_valid    (plan_all_arm_valid),
      .plan_all_arm          (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .host_sob_cfg          (host_sob_cfg),
      .sob_acq_valid         (sob_acq_valid),
      .sob_acq_sums          (sob_acq_sums),
      .acq_sob_ready         (acq_sob_ready),
      .sob_all_outcome_valid (sob_all_outcome_valid),
      .sob_all_outcome       (sob_all_outcome)
  );

  always #5 clk = ~clk;

  // EXPECTATIONS, BY ARM NUMBER
  int expect_count;
  bit expect_detected[MAX_KEYS];
  int expect_start[MAX_KEYS];
  int expect_cell[MAX_KEYS];
  longint expect_energy[MAX_KEYS];
  int expect_metric[MAX_KEYS];
  int expect_sums[MAX_KEYS][SUM_VALUES];
  int outcome_seen[MAX_KEYS];
  bit interrupted[MAX_KEYS];
  bit reset_seen;
  int reset_release;
  bit unarmed_phase;  // nothing armed since the last reset
  int unarmed_samples;
  int acq_seen[MAX_KEYS];
  int key_of_ctx[NUM_CTX];
  int arms;

  int errors;
  int cycle;
  int end_cycle;
  int detections;
  int misses;
  int stalls;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // sums offered and not taken in the last cycle
  jh_sob_acq_t held[NUM_PIPES];
  bit stalled[NUM_PIPES];

  // FILE READING
  int events_file;
  string outdir;

  task automatic read_expectations();
    int file;
    int code;
    string kind;
    int key;
    int ctx;
    int detected;
    int start;
    file = $fopen({outdir, "/expect.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open expect.txt");
    code = $fscanf(file, "%d\n", expect_count);
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%s %d %d", kind, key, ctx);
      if (code != 3) break;
      if (kind == "I") begin
        interrupted[key] = 1'b1;
        code = $fscanf(file, "\n");
      end else if (kind == "O") begin
        code = $fscanf(file, "%d %d\n", detected, start);
        expect_detected[key] = detected != 0;
        expect_start[key] = start;
      end else begin
        code = $fscanf(file, "%d %d %d %d", start, expect_cell[key], expect_energy[key],
                       expect_metric[key]);
        for (int i = 0; i < SUM_VALUES; i++) begin
          code = $fscanf(file, "%d", expect_sums[key][i]);
        end
      end
    end
    $fclose(file);
  endtask

  // pending event read from the file
  string next_kind;
  int next_cycle;
  bit have_next;

  task automatic read_event_head();
    int code;
    code = $fscanf(events_file, "%s %d", next_kind, next_cycle);
    have_next = code == 2;
  endtask

  task automatic drive_events();
    select_all_valid = '0;
    plan_all_arm_valid = 1'b0;
    plan_all_release_valid = 1'b0;
    if (cycle == reset_release) rst_n = 1'b1;
    while (have_next && next_cycle == cycle) begin
      int code;
      if (next_kind == "X") begin
        int length;
        code = $fscanf(events_file, "%d\n", length);
        // reset in mid-feed, the next arm comes in the first cycle after it
        rst_n = 1'b0;
        reset_release = cycle + length;
        reset_seen = 1'b1;
        for (int pipe = 0; pipe < NUM_PIPES; pipe++) stalled[pipe] = 1'b0;
      end else if (next_kind == "N") begin
        code = $fscanf(events_file, "\n");
        unarmed_phase = 1'b1;
      end else if (next_kind == "C") begin
        int low, high, search_steps;
        code = $fscanf(events_file, "%d %d %d\n", low, high, search_steps);
        host_sob_cfg.threshold_low = 16'(low);
        host_sob_cfg.threshold_high = 16'(high);
        host_sob_cfg.search_steps = 8'(search_steps);
      end else if (next_kind == "S") begin
        int pipe, ctx, index, last, exponent, re, im;
        code = $fscanf(events_file, "%d %d %d %d %d %d %d\n", pipe, ctx, index, last, exponent, re,
                       im);
        select_all_valid[pipe] = 1'b1;
        if (unarmed_phase) unarmed_samples++;
        select_all_sample[pipe].ctx = CTX_W'(ctx);
        select_all_sample[pipe].index = SAMPLE_IDX_W'(index);
        select_all_sample[pipe].last = last != 0;
        select_all_sample[pipe].exponent = SEL_EXP_W'(exponent);
        select_all_sample[pipe].data.re = SEL_W'(re);
        select_all_sample[pipe].data.im = SEL_W'(im);
      end else if (next_kind == "A") begin
        int ctx, guard, rate;
        code = $fscanf(events_file, "%d %d %d\n", ctx, guard, rate);
        plan_all_arm_valid = 1'b1;
        plan_all_arm = '0;
        plan_all_arm.ctx = CTX_W'(ctx);
        plan_all_arm.guard = GUARD_W'(guard);
        plan_all_arm.entry.rate = jh_rate_e'(rate);
        plan_all_arm.entry.length = LEN_W'(144);
        key_of_ctx[ctx] = arms;
        arms++;
      end else begin
        int ctx;
        code = $fscanf(events_file, "%d\n", ctx);
        plan_all_release_valid = 1'b1;
        plan_all_release_ctx = CTX_W'(ctx);
      end
      read_event_head();
    end
  endtask

  // OUTPUT CHECKS

  task automatic check_outputs();
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (unarmed_phase) begin
        if (sob_all_outcome_valid[pipe]) begin
          fail($sformatf(
               "outcome of context %0d, not armed since the reset", sob_all_outcome[pipe].ctx));
        end
        if (sob_acq_valid[pipe]) begin
          fail($sformatf(
               "sums of context %0d offered, not armed since the reset", sob_acq_sums[pipe].ctx));
        end
        continue;
      end
      if (sob_all_outcome_valid[pipe]) begin
        int ctx = sob_all_outcome[pipe].ctx;
        int key = key_of_ctx[ctx];
        if (ctx / SLOTS_PER_PIPE != pipe)
          fail($sformatf("outcome of context %0d on pipe %0d", ctx, pipe));
        outcome_seen[key]++;
        if (interrupted[key] && reset_seen) begin
          fail($sformatf("context %0d arm %0d: outcome after the reset", ctx, key));
        end
        if (sob_all_outcome[pipe].detected) detections++;
        else misses++;
        if (sob_all_outcome[pipe].detected != expect_detected[key] ||
            (expect_detected[key] && sob_all_outcome[pipe].start_index != SAMPLE_IDX_W'(expect_start[key]))) begin
          fail($sformatf(
               "context %0d arm %0d: outcome %0d start %0d, model %0d start %0d",
               ctx,
               key,
               sob_all_outcome[pipe].detected,
               sob_all_outcome[pipe].start_index,
               expect_detected[key],
               expect_start[key]
               ));
        end
      end

      if (stalled[pipe]) begin
        if (!sob_acq_valid[pipe] || sob_acq_sums[pipe] != held[pipe]) begin
          fail($sformatf("pipe %0d: sums changed or withdrawn before ready", pipe));
        end
      end
      stalled[pipe] = sob_acq_valid[pipe] && !acq_sob_ready[pipe];
      held[pipe] = sob_acq_sums[pipe];
      if (sob_acq_valid[pipe] && !acq_sob_ready[pipe]) stalls++;

      if (sob_acq_valid[pipe] && acq_sob_ready[pipe]) begin
        jh_sob_acq_t sums = sob_acq_sums[pipe];
        int ctx = sums.ctx;
        int key = key_of_ctx[ctx];
        int got[SUM_VALUES];
        int metric_error;
        acq_seen[key]++;
        if (interrupted[key] && reset_seen) begin
          fail($sformatf("context %0d arm %0d: sums after the reset", ctx, key));
        end
        for (int k = 0; k < 8; k++) begin
          got[2*k] = sums.seg_on[k].re;
          got[2*k+1] = sums.seg_on[k].im;
          got[ON_VALUES+2*k] = sums.seg_mid[k].re;
          got[ON_VALUES+2*k+1] = sums.seg_mid[k].im;
        end
        if (!expect_detected[key]) begin
          fail($sformatf("context %0d arm %0d: sums offered for a miss", ctx, key));
        end else begin
          metric_error = int'(sums.metric) - expect_metric[key];
          if (sums.start_index != SAMPLE_IDX_W'(expect_start[key]) ||
              int'(sums.freq_cell) != expect_cell[key] ||
              longint'(sums.energy) != expect_energy[key] || metric_error > 2 || metric_error < -2) begin
            fail($sformatf(
                 "context %0d arm %0d: start %0d cell %0d energy %0d metric %0d, model %0d %0d %0d %0d",
                 ctx,
                 key,
                 sums.start_index,
                 sums.freq_cell,
                 sums.energy,
                 sums.metric,
                 expect_start[key],
                 expect_cell[key],
                 expect_energy[key],
                 expect_metric[key]
                 ));
          end
          for (int i = 0; i < SUM_VALUES; i++) begin
            if (got[i] != expect_sums[key][i]) begin
              fail($sformatf(
                   "context %0d arm %0d: sum value %0d is %0d, model %0d",
                   ctx,
                   key,
                   i,
                   got[i],
                   expect_sums[key][i]
                   ));
            end
          end
        end
      end
    end
  endtask

  initial begin
    int file;
    int code;
    longint unsigned preamble;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    file = $fopen({outdir, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open config.txt");
    code = $fscanf(file, "%h %d", preamble, end_cycle);
    $fclose(file);
    if (code != 2) $fatal(1, "config.txt unreadable");
    host_sob_cfg = '0;
    host_sob_cfg.preamble = preamble;
    read_expectations();
    events_file = $fopen({outdir, "/events.txt"}, "r");
    if (events_file == 0) $fatal(1, "cannot open events.txt");
    read_event_head();

    errors = 0;
    reset_seen = 1'b0;
    reset_release = -1;
    unarmed_phase = 1'b0;
    unarmed_samples = 0;
    arms = 0;
    cycle = 0;
    select_all_valid = '0;
    plan_all_arm_valid = 1'b0;
    plan_all_release_valid = 1'b0;
    acq_sob_ready = '0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) stalled[pipe] = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < end_cycle) begin
      @(negedge clk);
      // ready is chosen for the coming edge, so the transfer is checked with it
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        acq_sob_ready[pipe] = $urandom_range(99) < 40;
      end
      check_outputs();
      cycle++;
      drive_events();
    end

    for (int key = 0; key < expect_count; key++) begin
      if (interrupted[key]) begin
        if (outcome_seen[key] > 1 || acq_seen[key] > outcome_seen[key]) begin
          fail($sformatf(
               "arm %0d: %0d outcomes and %0d sums around the reset",
               key,
               outcome_seen[key],
               acq_seen[key]
               ));
        end
      end else if (outcome_seen[key] != 1) begin
        fail($sformatf("arm %0d: %0d outcomes", key, outcome_seen[key]));
      end
      if (!interrupted[key] && acq_seen[key] != int'(expect_detected[key])) begin
        fail($sformatf(
             "arm %0d: %0d sets of sums for detected %0d", key, acq_seen[key], expect_detected[key]
             ));
      end
    end
    $display("arms %0d, detections %0d, misses %0d, stalled cycles %0d", arms, detections, misses,
             stalls);
    $display("%0d samples of contexts not armed since the last reset", unarmed_samples);
    if (arms != expect_count || detections == 0 || misses == 0 || stalls == 0 || !reset_seen ||
        unarmed_samples == 0) begin
      fail("stimulus did not exercise the search");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
