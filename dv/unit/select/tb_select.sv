// Testbench of the burst selector against the filter-chain model's vectors.
module tb_select;
  import jh_pkg::*;

  localparam int CHAN_LATENCY = 30;  // cycles from a frame's last tick to its last group
  localparam int MAX_FRAMES = 8192;
  localparam int LATENCY_LIMIT = 2600;  // cycles from the tick a sample stands for
  localparam int WATCHDOG = 200000;

  typedef struct {
    int index;
    int re16;
    int im16;
    bit last;
    longint tick6;
    int exponent_min;
    int exponent_max;
    bit ontime;
    int ideal_re16;
    int ideal_im16;
    bit aborted;
    int segment;
  } expect_t;

  typedef struct {
    int index;
    int re16;
    int im16;
    bit last;
    longint tick6;
    bit aborted;
  } wide_expect_t;

  logic clk;
  logic rst_n;
  logic chan_select_valid;
  jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_select_bins;
  logic [TICK_W-1:0] plan_all_tick;
  logic plan_all_arm_valid;
  jh_arm_t plan_all_arm;
  logic plan_all_release_valid;
  logic [CTX_W-1:0] plan_all_release_ctx;
  logic [NUM_PIPES-1:0] select_all_valid;
  jh_sel_sample_t [NUM_PIPES-1:0] select_all_sample;
  logic [NUM_PIPES-1:0] select_hold_valid;
  jh_wide_sample_t [NUM_PIPES-1:0] select_hold_sample;
  logic select_front_active;

  jh_select u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .chan_select_valid     (chan_select_valid),
      .chan_select_bins      (chan_select_bins),
      .plan_all_tick         (plan_all_tick),
      .plan_all_arm_valid    (plan_all_arm_valid),
      .plan_all_arm          (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .select_all_valid      (select_all_valid),
      .select_all_sample     (select_all_sample),
      .select_hold_valid     (select_hold_valid),
      .select_hold_sample    (select_hold_sample),
      .select_front_active   (select_front_active)
  );

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  // STIMULUS AND EXPECTATIONS
  logic [2*BIN_W-1:0] bins_mem[MAX_FRAMES*NUM_BINS];
  int num_frames;
  expect_t expect_q[NUM_CTX][$];
  wide_expect_t wide_q[NUM_CTX][$];
  int wide_checked;
  int wide_max_error16;
  int wide_last_seen;
  longint wide_max_lag6;
  longint cmd_tick[$];
  string cmd_kind[$];
  longint cmd_args[$][7];
  longint end_tick;
  int tolerance16;
  int errors;
  int checked;
  int max_error16;
  int exponent_misses;  // samples whose exponent the model leaves open
  longint max_lag6;
  // aperture windows per context for the activity check
  longint window_open[NUM_CTX];
  longint window_close[NUM_CTX];
  bit window_armed[NUM_CTX];
  // burst quality per context segment
  real burst_error[NUM_CTX];
  real burst_signal[NUM_CTX];
  int burst_count[NUM_CTX];
  int bursts_checked;
  real mer_limit_db;

  task automatic load_files(string dir);
    int fd;
    int code;
    string kind;
    longint tick;
    longint args[7];
    int ctx;
    int count;
    int aborted;
    int segment;
    expect_t item;
    num_frames = 0;
    fd = $fopen({dir, "/bins.cfg"}, "r");
    if (fd == 0) $fatal(1, "bins.cfg missing");
    code = $fscanf(fd, "%d %d %d %f", num_frames, tolerance16, count, mer_limit_db);
    if (code != 4) $fatal(1, "bins.cfg unreadable");
    end_tick = longint'(count);
    $fclose(fd);
    if (num_frames > MAX_FRAMES) $fatal(1, "too many frames");
    $readmemh({dir, "/bins.mem"}, bins_mem, 0, num_frames * NUM_BINS - 1);

    fd = $fopen({dir, "/cmds.txt"}, "r");
    if (fd == 0) $fatal(1, "cmds.txt missing");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d\n",
          kind,
          tick,
          args[0],
          args[1],
          args[2],
          args[3],
          args[4],
          args[5],
          args[6]
      );
      if (code <= 0) break;
      if (code != 9) $fatal(1, "cmds.txt line unreadable");
      cmd_kind.push_back(kind);
      cmd_tick.push_back(tick);
      cmd_args.push_back(args);
    end
    $fclose(fd);

    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "expect.txt missing");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "S %d %d %d %d\n", ctx, count, aborted, segment);
      if (code <= 0) break;
      if (code != 4) $fatal(1, "expect.txt header unreadable");
      for (int i = 0; i < count; i++) begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d\n",
            item.index,
            item.re16,
            item.im16,
            item.last,
            item.tick6,
            item.exponent_min,
            item.exponent_max,
            item.ontime,
            item.ideal_re16,
            item.ideal_im16
        );
        if (code != 10) $fatal(1, "expect.txt line unreadable");
        item.aborted = aborted != 0;
        item.segment = segment;
        expect_q[ctx].push_back(item);
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/wide.txt"}, "r");
    if (fd == 0) $fatal(1, "wide.txt missing");
    while (!$feof(
        fd
    )) begin
      wide_expect_t wide_item;
      code = $fscanf(fd, "W %d %d %d\n", ctx, count, aborted);
      if (code <= 0) break;
      if (code != 3) $fatal(1, "wide.txt header unreadable");
      for (int i = 0; i < count; i++) begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d\n",
            wide_item.index,
            wide_item.re16,
            wide_item.im16,
            wide_item.last,
            wide_item.tick6
        );
        if (code != 5) $fatal(1, "wide.txt line unreadable");
        wide_item.aborted = aborted != 0;
        wide_q[ctx].push_back(wide_item);
      end
    end
    $fclose(fd);
  endtask

  // FRAME DRIVER
  // Frame f's group g is presented at tick 16 f + 16 + 2 g + 2 CHAN_LATENCY.
  always_comb begin
    longint offset;
    longint frame;
    longint group;
    chan_select_valid = 1'b0;
    chan_select_bins = '0;
    offset = longint'(plan_all_tick) - 16 - 2 * CHAN_LATENCY;
    if (offset >= 0) begin
      frame = offset / 16;
      group = (offset % 16) / 2;
      if (frame < longint'(num_frames)) begin
        chan_select_valid = 1'b1;
        for (int i = 0; i < BINS_PER_CYCLE; i++) begin
          chan_select_bins[i].frame = BIN_FRAME_W'(frame);
          chan_select_bins[i].bin   = BIN_IDX_W'(group * 4 + i);
          chan_select_bins[i].data  = bins_mem[frame*NUM_BINS+group*4+i];
        end
      end
    end
  end

  // COMMANDS
  int cmd_next;
  int reset_cycles;

  always @(posedge clk) begin
    plan_all_tick <= plan_all_tick + 2;
  end

  always @(posedge clk) begin
    plan_all_arm_valid <= 1'b0;
    plan_all_release_valid <= 1'b0;
    if (reset_cycles > 0) begin
      reset_cycles <= reset_cycles - 1;
      if (reset_cycles == 1) rst_n <= 1'b1;
    end
    while (cmd_next < cmd_tick.size() && cmd_tick[cmd_next] <= longint'(plan_all_tick) + 2) begin
      automatic longint args[7] = cmd_args[cmd_next];
      if (cmd_tick[cmd_next] != longint'(plan_all_tick) + 2) begin
        $fatal(1, "command at tick %0d missed", cmd_tick[cmd_next]);
      end
      case (cmd_kind[cmd_next])
        "A": begin
          plan_all_arm_valid <= 1'b1;
          plan_all_arm <= '0;
          plan_all_arm.ctx <= CTX_W'(args[0]);
          plan_all_arm.open_tick <= TICK_W'(args[1]);
          plan_all_arm.close_tick <= TICK_W'(args[2]);
          plan_all_arm.entry.rate <= jh_rate_e'(args[3]);
          plan_all_arm.entry.bin <= BIN_IDX_W'(args[4]);
          plan_all_arm.entry.offset <= OFFSET_W'(args[5]);
          window_open[args[0]] <= args[1];
          window_close[args[0]] <= args[2];
          window_armed[args[0]] <= 1'b1;
        end
        "R": begin
          plan_all_release_valid <= 1'b1;
          plan_all_release_ctx   <= CTX_W'(args[0]);
          window_armed[args[0]]  <= 1'b0;
        end
        "X": begin
          rst_n <= 1'b0;
          reset_cycles <= int'(args[0]);
          for (int c = 0; c < NUM_CTX; c++) begin
            window_armed[c] <= 1'b0;
            while (expect_q[c].size() > 0 && expect_q[c][0].aborted) void'(expect_q[c].pop_front());
            while (wide_q[c].size() > 0 && wide_q[c][0].aborted) void'(wide_q[c].pop_front());
          end
        end
        default: $fatal(1, "unknown command %s", cmd_kind[cmd_next]);
      endcase
      cmd_next = cmd_next + 1;
    end
  end

  // SAMPLE COMPARISON
  // Shared by both outputs: index and last flag, value within the tolerance,
  // and the lag behind the tick the sample stands for. Returns 1 on a match.
  function automatic bit sample_matches(input string kind, input int ctx, input int got_index,
                                        input bit got_last, input int got_re, input int got_im,
                                        input int want_index, input bit want_last,
                                        input int want_re16, input int want_im16,
                                        input longint want_tick6, ref int worst16,
                                        ref longint worst_lag6);
    int error_re = got_re * 16 - want_re16;
    int error_im = got_im * 16 - want_im16;
    longint lag6 = 6 * longint'(plan_all_tick) - want_tick6;
    if (error_re < 0) error_re = -error_re;
    if (error_im < 0) error_im = -error_im;
    if (error_re > worst16) worst16 = error_re;
    if (error_im > worst16) worst16 = error_im;
    if (lag6 > worst_lag6) worst_lag6 = lag6;
    if (got_index != want_index || got_last != want_last) begin
      $error("context %0d: %s index %0d last %0d, expected %0d last %0d", ctx, kind, got_index,
             got_last, want_index, want_last);
    end else if (error_re > tolerance16 || error_im > tolerance16) begin
      $error("context %0d %s %0d: got (%0d, %0d), expected (%0.2f, %0.2f)", ctx, kind, got_index,
             got_re, got_im, want_re16 / 16.0, want_im16 / 16.0);
    end else if (lag6 > 6 * 2 * LATENCY_LIMIT || lag6 < 0) begin
      $error("context %0d %s %0d left %0d ticks after its tick", ctx, kind, got_index, lag6 / 6);
    end else begin
      return 1'b1;
    end
    errors++;
    return 1'b0;
  endfunction

  // OUTPUT CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (select_all_valid[p]) begin
          automatic jh_sel_sample_t sample = select_all_sample[p];
          automatic int ctx = int'(sample.ctx);
          automatic expect_t item;
          automatic logic signed [SEL_W-1:0] field_re = sample.data.re;
          automatic logic signed [SEL_W-1:0] field_im = sample.data.im;
          automatic int got_re = field_re;
          automatic int got_im = field_im;
          if (int'(sample.ctx[CTX_W-1:SLOT_W]) != p) begin
            $error("pipe %0d carries context %0d", p, ctx);
            errors++;
          end else if (expect_q[ctx].size() == 0) begin
            $error("context %0d: unexpected sample %0d", ctx, sample.index);
            errors++;
          end else begin
            item = expect_q[ctx].pop_front();
            if (sample_matches("sample", ctx, int'(sample.index), sample.last, got_re, got_im,
                               item.index, item.last, item.re16, item.im16, item.tick6,
                               max_error16, max_lag6)
                && (int'(sample.exponent) < item.exponent_min
                || int'(sample.exponent) > item.exponent_max)) begin
              $error("context %0d sample %0d: exponent %0d, expected %0d to %0d", ctx,
                     sample.index, sample.exponent, item.exponent_min, item.exponent_max);
              errors++;
            end
            if (item.exponent_min != item.exponent_max) exponent_misses++;
            checked++;
            if (item.ontime) begin
              burst_error[ctx] += (real'(got_re) * 16 - item.ideal_re16) ** 2
                  + (real'(got_im) * 16 - item.ideal_im16) ** 2;
              burst_signal[ctx] += real'(item.ideal_re16) ** 2 + real'(item.ideal_im16) ** 2;
              burst_count[ctx]++;
            end
            if (sample.last && burst_count[ctx] > 0) begin
              automatic real mer = 10.0 * $log10(burst_signal[ctx] / (burst_error[ctx] + 1e-9));
              $display("context %0d segment %0d: burst of %0d symbols, MER %0.1f dB", ctx,
                       item.segment, burst_count[ctx], mer);
              if (mer < mer_limit_db) begin
                $error("context %0d: on-time MER %0.1f dB below %0.1f dB", ctx, mer, mer_limit_db);
                errors++;
              end
              bursts_checked++;
              burst_error[ctx]  = 0.0;
              burst_signal[ctx] = 0.0;
              burst_count[ctx]  = 0;
            end
          end
        end
      end
    end
  end

  // WIDEBAND CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (select_hold_valid[p]) begin
          automatic jh_wide_sample_t sample = select_hold_sample[p];
          automatic int ctx = int'(sample.ctx);
          automatic wide_expect_t item;
          automatic logic signed [BIN_W-1:0] field_re = sample.data.re;
          automatic logic signed [BIN_W-1:0] field_im = sample.data.im;
          if (int'(sample.ctx[CTX_W-1:SLOT_W]) != p) begin
            $error("pipe %0d carries wideband context %0d", p, ctx);
            errors++;
          end else if (wide_q[ctx].size() == 0) begin
            $error("context %0d: unexpected wideband sample %0d", ctx, sample.index);
            errors++;
          end else begin
            item = wide_q[ctx].pop_front();
            void'(sample_matches("wideband", ctx, int'(sample.index), sample.last,
                                 int'(field_re), int'(field_im), item.index, item.last,
                                 item.re16, item.im16, item.tick6, wide_max_error16,
                                 wide_max_lag6));
            if (sample.last) wide_last_seen++;
            wide_checked++;
          end
        end
      end
    end
  end

  // No pipe may emit during or right after a datapath reset.
  always @(posedge clk) begin
    if (!rst_n && (select_all_valid != '0 || select_hold_valid != '0)) begin
      $error("sample during reset");
      errors++;
    end
  end

  // ACTIVITY FLAG
  int activity_errors;
  int peak_open;  // most apertures open at once
  always @(posedge clk) begin
    automatic bit expected = 1'b0;
    automatic int open_count = 0;
    if (rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (window_armed[c] && longint'(plan_all_tick) + 1 >= window_open[c]
            && longint'(plan_all_tick) < window_close[c]) begin
          expected = 1'b1;
          open_count++;
        end
      end
      if (open_count > peak_open) peak_open = open_count;
      if (select_front_active !== expected) begin
        if (activity_errors < 10) begin
          $error("front active %0d, expected %0d at tick %0d", select_front_active, expected,
                 plan_all_tick);
        end
        activity_errors++;
      end
    end
  end

  // MAIN
  initial begin
    string dir;
    int cycles;
    int active_cycles;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    errors = 0;
    checked = 0;
    max_error16 = 0;
    exponent_misses = 0;
    max_lag6 = 0;
    wide_checked = 0;
    wide_max_error16 = 0;
    wide_last_seen = 0;
    wide_max_lag6 = 0;
    activity_errors = 0;
    peak_open = 0;
    bursts_checked = 0;
    cmd_next = 0;
    reset_cycles = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      burst_error[c]  = 0.0;
      burst_signal[c] = 0.0;
      burst_count[c]  = 0;
      window_armed[c] = 1'b0;
    end
    load_files(dir);
    plan_all_tick = '0;
    plan_all_arm_valid = 1'b0;
    plan_all_arm = '0;
    plan_all_release_valid = 1'b0;
    plan_all_release_ctx = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    cycles = 0;
    active_cycles = 0;
    while (longint'(plan_all_tick) < end_tick) begin
      @(posedge clk);
      cycles++;
      if (select_front_active) active_cycles++;
      if (cycles > WATCHDOG) $fatal(1, "watchdog");
    end
    repeat (8) @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (expect_q[c].size() != 0) begin
        $error("context %0d: %0d samples missing, next index %0d", c, expect_q[c].size(),
               expect_q[c][0].index);
        errors++;
      end
      if (wide_q[c].size() != 0) begin
        $error("context %0d: %0d wideband samples missing, next index %0d", c, wide_q[c].size(),
               wide_q[c][0].index);
        errors++;
      end
    end
    if (activity_errors != 0) errors++;
    $display("checked %0d samples, worst error %0.2f LSB, open exponents %0d, bursts %0d", checked,
             max_error16 / 16.0, exponent_misses, bursts_checked);
    $display("checked %0d wideband samples, worst error %0.2f LSB, %0d feeds ended", wide_checked,
             wide_max_error16 / 16.0, wide_last_seen);
    $display("longest wideband lag %0d cycles after the tick a sample stands for",
             wide_max_lag6 / 12);
    $display("longest lag %0d cycles after the tick a sample stands for", max_lag6 / 12);
    $display("front active in %0d of %0d cycles, at most %0d apertures open at once",
             active_cycles, cycles, peak_open);
    if (checked == 0) $fatal(1, "no samples checked");
    if (wide_checked == 0) $fatal(1, "no wideband samples checked");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
