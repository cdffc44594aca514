// Testbench of the acquisition estimators against float estimates and the truth.
module tb_acq;
  import jh_pkg::*;

  localparam int MAX_CASES = 512;
  localparam int LATENCY_MAX = 64;
  localparam int WAIT_MAX = 2 * NUM_PIPES;
  localparam int GAIN_REF = 560;

  // TOLERANCES, RTL AGAINST THE FLOAT ESTIMATES
  localparam int TOL_PHASE = 48;  // 2^16 per turn
  localparam int TOL_FREQ = 40000;  // 2^-32 cycles per sample
  localparam int TOL_TAU = 2;
  localparam real TOL_AMP = 0.01;  // relative
  localparam real TOL_NOISE_ABS = 0.004;
  localparam real TOL_NOISE_REL = 0.04;
  localparam int TOL_POWER = 2;  // 1/16 dB, log table step and rounding
  localparam int TOL_ARRIVAL = 3;

  // ERRORS AGAINST THE TRUTH
  // Limits per Es/N0 group come from the generator: a case may miss by a number of the model's
  // RMS errors, and the group's RMS may reach a factor of the model's. A group judges only the
  // quantities the generator marks, and prints the others.
  localparam int MAX_GROUPS = 4;
  localparam int QTYS = 5;  // phase, frequency, timing, relative amplitude and noise
  localparam real PI = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n;
  always #1.5 clk = ~clk;

  logic [NUM_PIPES-1:0] sob_acq_valid;
  jh_sob_acq_t [NUM_PIPES-1:0] sob_acq_sums;
  logic [NUM_PIPES-1:0] acq_sob_ready;
  logic plan_all_arm_valid;
  jh_arm_t plan_all_arm;
  logic plan_all_release_valid;
  logic [CTX_W-1:0] plan_all_release_ctx;
  logic acq_all_valid;
  jh_acq_result_t acq_all_result;

  jh_acq u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .sob_acq_valid     (sob_acq_valid),
      .sob_acq_sums      (sob_acq_sums),
      .acq_sob_ready     (acq_sob_ready),
      .plan_all_arm_valid(plan_all_arm_valid),
      .plan_all_arm      (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .host_acq_gain_ref (GAIN_W'(GAIN_REF)),
      .acq_all_valid     (acq_all_valid),
      .acq_all_result    (acq_all_result)
  );

  // CASES
  typedef struct {
    int pipe;
    int ctx;
    jh_sob_acq_t sums;
    int guard;
    int rate;
    int phase;
    int freq;
    int tau;
    real amp;
    real gain;
    real noise;
    int power;
    int arrival;
    real true_phase;  // radians
    real true_freq;  // cycles per symbol
    real true_tau;  // symbols
    real true_amp;
    real true_noise;
    int group;  // 0 for the level range, which is not held to the truth
  } case_t;

  case_t cases[MAX_CASES];
  int num_cases;
  int num_groups;
  real rms_factor;
  real outlier_limit[MAX_GROUPS][QTYS];
  real model_rms[MAX_GROUPS][QTYS];
  int judged[MAX_GROUPS][QTYS];
  real square_sum[MAX_GROUPS][QTYS];
  int group_count[MAX_GROUPS];
  int errors = 0;
  int results = 0;
  int lost = 0;
  longint accept_cycle[NUM_CTX];
  int pending_case[NUM_CTX];
  longint cycle = 0;

  function automatic int wrap16(int value);
    int v = value & 16'hFFFF;
    return (v >= 32768) ? v - 65536 : v;
  endfunction

  function automatic int sext(int value, int width);
    int v = value & ((1 << width) - 1);
    return (v >= (1 << (width - 1))) ? v - (1 << width) : v;
  endfunction

  function automatic real ufloat(jh_ufloat_t value);
    return real'(value.mant) * (2.0 ** (real'(value.exponent) - 11.0));
  endfunction

  function automatic real fabs(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic read_cases(string path);
    int fd;
    int n;
    int fields[80];
    longint energy;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    n = $fscanf(fd, "%h", num_cases);
    if (n != 1 || num_cases > MAX_CASES) $fatal(1, "bad case count");
    for (int c = 0; c < num_cases; c++) begin
      for (int f = 0; f < 38; f++) n = $fscanf(fd, "%h", fields[f]);
      n = $fscanf(fd, "%h", energy);
      for (int f = 38; f < 52; f++) begin
        n = $fscanf(fd, "%h", fields[f]);
        if (n != 1) $fatal(1, "short case line %0d", c);
      end
      cases[c].pipe = fields[0];
      cases[c].ctx = fields[1];
      cases[c].sums = '0;
      cases[c].sums.ctx = CTX_W'(fields[1]);
      cases[c].sums.start_index = SAMPLE_IDX_W'(fields[2]);
      cases[c].sums.freq_cell = CELL_W'(fields[3]);
      cases[c].guard = fields[4];
      cases[c].rate = fields[5];
      for (int k = 0; k < 8; k++) begin
        cases[c].sums.seg_on[k].re  = ACQ_SUM_W'(fields[6+2*k]);
        cases[c].sums.seg_on[k].im  = ACQ_SUM_W'(fields[7+2*k]);
        cases[c].sums.seg_mid[k].re = ACQ_SUM_W'(fields[22+2*k]);
        cases[c].sums.seg_mid[k].im = ACQ_SUM_W'(fields[23+2*k]);
      end
      cases[c].sums.energy = ENERGY_W'(energy);
      cases[c].phase = fields[38];
      cases[c].freq = fields[39];
      cases[c].tau = sext(fields[40], 9);
      cases[c].amp = real'(fields[41]) / 256.0;
      cases[c].gain = real'(fields[42]) / 1048576.0;
      cases[c].noise = real'(fields[43]) / 16777216.0;
      cases[c].power = sext(fields[44], 16);
      cases[c].arrival = sext(fields[45], 24);
      cases[c].true_phase = 2.0 * PI * real'(fields[46]) / 16777216.0;
      cases[c].true_freq = 2.0 * real'(fields[47]) / 4294967296.0;
      cases[c].true_tau = real'(sext(fields[48], 24)) / 65536.0;
      cases[c].true_amp = real'(fields[49]) / 256.0;
      cases[c].true_noise = real'(fields[50]) / 16777216.0;
      cases[c].group = fields[51];
      if (cases[c].group > MAX_GROUPS) $fatal(1, "case %0d: group %0d", c, cases[c].group);
    end
    $fclose(fd);
  endtask

  task automatic read_limits(string path);
    int fd;
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    n = $fscanf(fd, "%d %f", num_groups, rms_factor);
    if (n != 2 || num_groups >= MAX_GROUPS) $fatal(1, "bad limits header");
    for (int g = 1; g <= num_groups; g++) begin
      for (int q = 0; q < QTYS; q++) begin
        n = $fscanf(fd, "%f", outlier_limit[g][q]);
        if (n != 1) $fatal(1, "short limits line %0d", g);
      end
      for (int q = 0; q < QTYS; q++) begin
        n = $fscanf(fd, "%f", model_rms[g][q]);
        if (n != 1) $fatal(1, "short limits line %0d", g);
      end
      for (int q = 0; q < QTYS; q++) begin
        n = $fscanf(fd, "%d", judged[g][q]);
        if (n != 1 || judged[g][q] < 0 || judged[g][q] > 1)
          $fatal(1, "bad judged flags, line %0d", g);
      end
    end
    $fclose(fd);
  endtask

  function automatic real wrap_pi(real value);
    real v = value;
    while (v > PI) v -= 2.0 * PI;
    while (v < -PI) v += 2.0 * PI;
    return v;
  endfunction

  // the result against the truth, in radians, cycles per symbol, symbols and relative amplitude
  task automatic check_against_truth(int c, jh_acq_result_t r);
    string names[QTYS] = '{"phase", "frequency", "timing", "amplitude", "noise"};
    real error[QTYS];
    int g = cases[c].group;
    if (g == 0) return;
    error[0] = wrap_pi(2.0 * PI * real'(r.phase) / 65536.0 - cases[c].true_phase);
    error[1] = 2.0 * real'(r.freq) / 4294967296.0 - cases[c].true_freq;
    error[2] = real'(r.tau) / 256.0 - cases[c].true_tau;
    error[3] = real'(r.amplitude) / cases[c].true_amp - 1.0;
    error[4] = ufloat(r.noise) / cases[c].true_noise - 1.0;
    group_count[g]++;
    for (int q = 0; q < QTYS; q++) begin
      square_sum[g][q] += error[q] * error[q];
      if (judged[g][q] != 0 && fabs(error[q]) > outlier_limit[g][q]) begin
        $error("case %0d: %s error %g against the truth, limit %g", c, names[q], error[q],
               outlier_limit[g][q]);
        errors++;
      end
    end
  endtask

  task automatic check_group_rms();
    string names[QTYS] = '{"phase", "frequency", "timing", "amplitude", "noise"};
    real rms;
    for (int g = 1; g <= num_groups; g++) begin
      if (group_count[g] < 40) begin
        $error("group %0d: only %0d results against the truth", g, group_count[g]);
        errors++;
        continue;
      end
      for (int q = 0; q < QTYS; q++) begin
        rms = $sqrt(square_sum[g][q] / real'(group_count[g]));
        $display("group %0d %s: RMS %g, model %g, over %0d results%s", g, names[q], rms,
                 model_rms[g][q], group_count[g],
                 judged[g][q] != 0 ? "" : ", not judged in this group");
        if (judged[g][q] != 0 && rms > rms_factor * model_rms[g][q]) begin
          $error("group %0d: %s RMS %g over %g x the model's %g", g, names[q], rms, rms_factor,
                 model_rms[g][q]);
          errors++;
        end
      end
    end
  endtask

  // CHECKS OF ONE RESULT
  task automatic check_result(jh_acq_result_t r);
    int  c = pending_case[r.ctx];
    int  d;
    real rel;
    if (c < 0) begin
      $error("result for ctx %0d with nothing pending", r.ctx);
      errors++;
      return;
    end
    pending_case[r.ctx] = -1;
    results++;
    if (cycle - accept_cycle[r.ctx] > LATENCY_MAX) begin
      $error("case %0d: latency %0d cycles", c, cycle - accept_cycle[r.ctx]);
      errors++;
    end
    if (r.start_index != cases[c].sums.start_index) begin
      $error("case %0d: start_index %0d", c, r.start_index);
      errors++;
    end
    d = wrap16(int'(r.phase) - cases[c].phase);
    if (d > TOL_PHASE || d < -TOL_PHASE) begin
      $error("case %0d: phase %0d against %0d", c, r.phase, cases[c].phase);
      errors++;
    end
    d = int'(r.freq) - cases[c].freq;
    if (d > TOL_FREQ || d < -TOL_FREQ) begin
      $error("case %0d: freq %0d against %0d", c, r.freq, cases[c].freq);
      errors++;
    end
    d = int'(r.tau) - cases[c].tau;
    if (d > TOL_TAU || d < -TOL_TAU) begin
      $error("case %0d: tau %0d against %0d", c, r.tau, cases[c].tau);
      errors++;
    end
    rel = fabs(real'(r.amplitude) - cases[c].amp) / cases[c].amp;
    if (rel > TOL_AMP && fabs(real'(r.amplitude) - cases[c].amp) > 1.0) begin
      $error("case %0d: amplitude %0d against %f", c, r.amplitude, cases[c].amp);
      errors++;
    end
    rel = fabs(ufloat(r.gain) - cases[c].gain) / cases[c].gain;
    if (rel > TOL_AMP && fabs(real'(r.amplitude) - cases[c].amp) > 1.0) begin
      $error("case %0d: gain %f against %f", c, ufloat(r.gain), cases[c].gain);
      errors++;
    end
    // the noise follows the amplitude error twice over, on top of the signal share
    if (fabs(
            ufloat(r.noise) - cases[c].noise
        ) > TOL_NOISE_ABS + TOL_NOISE_REL * cases[c].noise + 2.0 * (cases[c].noise + 0.96) * (fabs(
            real'(r.amplitude) - cases[c].amp
        ) + 0.5) / cases[c].amp) begin
      $error("case %0d: noise %f against %f", c, ufloat(r.noise), cases[c].noise);
      errors++;
    end
    d = int'(r.power) - cases[c].power;
    if (real'(d < 0 ? -d : d) > real'(TOL_POWER) + 139.0 * fabs(
            real'(r.amplitude) - cases[c].amp
        ) / cases[c].amp) begin
      $error("case %0d: power %0d against %0d", c, r.power, cases[c].power);
      errors++;
    end
    d = int'(r.arrival) - cases[c].arrival;
    if (d > TOL_ARRIVAL || d < -TOL_ARRIVAL) begin
      $error("case %0d: arrival %0d against %0d", c, r.arrival, cases[c].arrival);
      errors++;
    end
    check_against_truth(c, r);
  endtask

  // DRIVERS, ONE QUEUE PER PIPE WITH RANDOM GAPS
  int next_case[NUM_PIPES];
  int wait_cycles[NUM_PIPES];
  int sent = 0;
  bit armed = 1'b0;

  function automatic int find_case(int pipe, int from);
    for (int c = from; c < num_cases; c++) begin
      if (cases[c].pipe == pipe) return c;
    end
    return num_cases;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // every context is released in the cycle after its result
    plan_all_release_valid <= rst_n && armed && acq_all_valid;
    plan_all_release_ctx <= acq_all_result.ctx;
    if (!rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) wait_cycles[p] = 0;
    end
    if (rst_n && armed) begin
      // handshake rules
      if ($countones(acq_sob_ready) > 1) begin
        $error("ready to %b at once", acq_sob_ready);
        errors++;
      end
      if ((acq_sob_ready & ~sob_acq_valid) != '0) begin
        $error("ready without valid");
        errors++;
      end
      if (acq_all_valid) check_result(acq_all_result);
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (sob_acq_valid[p] && acq_sob_ready[p]) begin
          accept_cycle[cases[next_case[p]].ctx] = cycle;
          pending_case[cases[next_case[p]].ctx] = next_case[p];
          next_case[p] = find_case(p, next_case[p] + 1);
          sob_acq_valid[p] <= 1'b0;
          wait_cycles[p] = 0;
          sent++;
        end else if (sob_acq_valid[p]) begin
          wait_cycles[p]++;
          if (wait_cycles[p] > WAIT_MAX) begin
            $error("pipe %0d waited %0d cycles", p, wait_cycles[p]);
            errors++;
          end
        end else if (next_case[p] < num_cases && pending_case[cases[next_case[p]].ctx] < 0 &&
                     $urandom_range(
                3
            ) != 0) begin
          sob_acq_valid[p] <= 1'b1;
          sob_acq_sums[p]  <= cases[next_case[p]].sums;
        end
      end
    end
  end

  // accepts must be two cycles apart
  logic accepted_q;
  always @(posedge clk) begin
    accepted_q <= rst_n && |(sob_acq_valid & acq_sob_ready);
    if (accepted_q && |(sob_acq_valid & acq_sob_ready)) begin
      $error("accepts in consecutive cycles");
      errors++;
    end
  end

  initial begin
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    read_cases({outdir, "/cases.txt"});
    read_limits({outdir, "/limits.txt"});
    for (int i = 0; i < NUM_CTX; i++) pending_case[i] = -1;
    for (int p = 0; p < NUM_PIPES; p++) begin
      next_case[p]   = find_case(p, 0);
      wait_cycles[p] = 0;
    end
    sob_acq_valid = '0;
    sob_acq_sums = '0;
    plan_all_arm_valid = 1'b0;
    plan_all_arm = '0;
    plan_all_release_valid = 1'b0;
    plan_all_release_ctx = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // arm every context once, its guard and rate are fixed by the generator
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int c = 0; c < num_cases; c++) begin
        if (cases[c].ctx == ctx) begin
          @(posedge clk);
          #0.1;
          plan_all_arm_valid = 1'b1;
          plan_all_arm.ctx = CTX_W'(ctx);
          plan_all_arm.entry.rate = jh_rate_e'(cases[c].rate);
          plan_all_arm.sched_tick = TICK_W'(48'h0000_1234_0000 + ctx);
          plan_all_arm.open_tick = plan_all_arm.sched_tick - TICK_W'(cases[c].guard);
          break;
        end
      end
    end
    @(posedge clk);
    #0.1 plan_all_arm_valid = 1'b0;
    armed = 1'b1;

    // reset in mid-traffic once half the results are in, the sets in flight are lost
    fork
      begin
        wait (results >= num_cases / 2);
        @(negedge clk);
        rst_n = 1'b0;
        for (int i = 0; i < NUM_CTX; i++) begin
          if (pending_case[i] >= 0) begin
            pending_case[i] = -1;
            lost++;
          end
        end
        repeat (3) begin
          @(negedge clk);
          if (acq_sob_ready != '0 || acq_all_valid) begin
            $error("ready or result in reset");
            errors++;
          end
        end
        rst_n = 1'b1;
      end
    join_none

    // run until every case not lost to the reset has its result
    fork
      wait (results + lost == num_cases && lost > 0);
      begin
        repeat (200000) @(posedge clk);
        $error("timeout with %0d of %0d results", results, num_cases);
        errors++;
      end
    join_any
    repeat (100) @(posedge clk);
    $display("%0d results, %0d sets lost to the reset", results, lost);
    check_group_rms();
    if (errors == 0 && results + lost == num_cases && lost > 0)
      $display("TEST PASSED: %0d cases", num_cases);
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
