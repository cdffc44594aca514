// Channelizer testbench: bins against the floating-point model, pass band, stop band and frame timing.
`timescale 1ns / 1ps
module tb_chan;
  import jh_pkg::*;

  localparam int MAX_CYCLES = 65536;
  localparam int MAX_FRAMES = 8192;
  localparam int EXPECT_FRAC = 16;
  // Per rail against the model: output rounding plus the coefficient and twiddle quantization,
  // which leaks into every bin in proportion to the strongest bin of the frame, at full scale.
  localparam real TOLERANCE = 3.0;
  // Mean error of one rail of one bin over the frames of the closing noise. Rounding the four
  // fraction bits of the transform half up gives +1/32 LSB, and the mean of about 4,000 outputs
  // has a spread of about 0.006 LSB.
  localparam real BIAS_LIMIT = 3.0 / 32.0;
  localparam int BIAS_MIN_OUTPUTS = 4000;
  localparam real RIPPLE_DB = 0.05;
  localparam real STOP_DB = -60.0;
  localparam real CENTRE_TICKS = 4.0;
  localparam logic signed [BIN_W-1:0] BIN_MAX = BIN_W'((1 << (BIN_W - 1)) - 1);

  logic clk = 1'b0;
  logic rst_n;
  logic front_chan_valid;
  jh_front_pair_t front_chan_pair;
  logic chan_select_valid;
  jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_select_bins;

  always #1.5 clk = !clk;

  jh_chan u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .front_chan_valid (front_chan_valid),
      .front_chan_pair  (front_chan_pair),
      .chan_select_valid(chan_select_valid),
      .chan_select_bins (chan_select_bins)
  );

  // STIMULUS AND EXPECTATIONS
  logic [73:0] stim[MAX_CYCLES];
  logic [47:0] expected[MAX_FRAMES*NUM_BINS];
  logic [1:0] frame_flags[MAX_FRAMES];
  int cycles;
  int frames;
  longint unsigned start_tick;
  longint unsigned first_frame;
  int impulse_tick;
  int impulse_lo;
  int impulse_hi;
  int bias_lo;
  int bias_hi;
  string outdir;

  // RECORDED OUTPUT
  logic signed [BIN_W-1:0] got_re[MAX_FRAMES*NUM_BINS];
  logic signed [BIN_W-1:0] got_im[MAX_FRAMES*NUM_BINS];
  int got_count[MAX_FRAMES];
  int errors = 0;
  int latency = -1;
  int compared = 0;
  int saturated = 0;
  real worst = 0.0;
  int worst_frame = 0;
  int worst_bin = 0;
  real error_sum[NUM_BINS][2];
  int error_count[NUM_BINS][2];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  initial begin
    int fd;
    int code;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    fd = $fopen({outdir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "config.txt missing");
    code = $fscanf(fd, "%d %d %d %d", cycles, frames, start_tick, first_frame);
    code = $fscanf(fd, "%d %d %d", impulse_tick, impulse_lo, impulse_hi);
    if (code != 3) $fatal(1, "config.txt unreadable");
    code = $fscanf(fd, "%d %d", bias_lo, bias_hi);
    if (code != 2) $fatal(1, "config.txt has no bias frames");
    $fclose(fd);
    if (cycles > MAX_CYCLES || frames > MAX_FRAMES) $fatal(1, "stimulus too long");
    $readmemh({outdir, "/stim.hex"}, stim);
    $readmemh({outdir, "/expected.hex"}, expected);
    $readmemh({outdir, "/frames.hex"}, frame_flags);
    for (int i = 0; i < MAX_FRAMES; i++) got_count[i] = 0;
  end

  // DRIVE
  int cycle = 0;
  logic [TICK_W-1:0] tick;

  assign tick = TICK_W'(start_tick + 64'(2 * cycle));

  always @(posedge clk) begin
    if (cycle < cycles) begin
      rst_n <= stim[cycle][73];
      front_chan_valid <= stim[cycle][72];
      front_chan_pair.tick <= tick;
      front_chan_pair.s1.im <= stim[cycle][71:54];
      front_chan_pair.s1.re <= stim[cycle][53:36];
      front_chan_pair.s0.im <= stim[cycle][35:18];
      front_chan_pair.s0.re <= stim[cycle][17:0];
    end else begin
      front_chan_valid <= 1'b0;
    end
    cycle <= cycle + 1;
  end

  initial begin
    rst_n = 1'b0;
    front_chan_valid = 1'b0;
    front_chan_pair = '0;
  end

  // KNOWN OUTPUTS
  always @(posedge clk) begin
    if (cycle > 4 && $isunknown(chan_select_valid)) fail("unknown valid");
    if (rst_n && chan_select_valid && $isunknown(chan_select_bins)) fail("unknown bin sample");
  end

  // MONITOR: ORDER AND VALUES
  int run_group = 0;
  logic [BIN_FRAME_W-1:0] run_frame;

  always @(posedge clk) begin
    if (rst_n && chan_select_valid) begin
      logic [BIN_FRAME_W-1:0] frame;
      int index;
      frame = chan_select_bins[0].frame;
      if (run_group == 0) begin
        int delay;
        run_frame = frame;
        // cycles from the pair holding the newest tick of the frame to its first bins
        delay = cycle - int'(((frame << 4) + BIN_FRAME_W'(14) - BIN_FRAME_W'(start_tick)) / 2) - 1;
        if (latency < 0) latency = delay;
        else if (delay != latency) fail($sformatf("latency %0d, earlier %0d", delay, latency));
      end
      index = int'((frame - BIN_FRAME_W'(first_frame)) & BIN_FRAME_W'(32'hFFFF_FFFF));
      for (int lane = 0; lane < BINS_PER_CYCLE; lane++) begin
        if (chan_select_bins[lane].bin != BIN_IDX_W'(4 * run_group + lane)) begin
          fail($sformatf(
               "bin %0d in lane %0d of group %0d", chan_select_bins[lane].bin, lane, run_group));
        end
        if (chan_select_bins[lane].frame != run_frame) begin
          fail($sformatf("frame number changes inside frame %0h", run_frame));
        end
      end
      if (index < 0 || index >= frames) begin
        fail($sformatf("frame %0h outside the stimulus", frame));
      end else begin
        if (frame_flags[index][0] == 1'b0) begin
          fail($sformatf(
               "frame %0d delivered although its window holds samples from before a reset", index));
        end
        for (int lane = 0; lane < BINS_PER_CYCLE; lane++) begin
          int  slot;
          real want_re;
          real want_im;
          real error_re;
          real error_im;
          slot = index * NUM_BINS + 4 * run_group + lane;
          got_re[slot] = chan_select_bins[lane].data.re;
          got_im[slot] = chan_select_bins[lane].data.im;
          if (got_re[slot] == BIN_MAX || got_re[slot] == -BIN_MAX - 1) saturated++;
          if (got_im[slot] == BIN_MAX || got_im[slot] == -BIN_MAX - 1) saturated++;
          want_re  = real'($signed(expected[slot][23:0])) / EXPECT_FRAC;
          want_im  = real'($signed(expected[slot][47:24])) / EXPECT_FRAC;
          error_re = real'(got_re[slot]) - want_re;
          error_im = real'(got_im[slot]) - want_im;
          if (index >= bias_lo && index <= bias_hi && got_re[slot] != BIN_MAX &&
              got_re[slot] != -BIN_MAX - 1) begin
            error_sum[4*run_group+lane][0] += error_re;
            error_count[4*run_group+lane][0]++;
          end
          if (index >= bias_lo && index <= bias_hi && got_im[slot] != BIN_MAX &&
              got_im[slot] != -BIN_MAX - 1) begin
            error_sum[4*run_group+lane][1] += error_im;
            error_count[4*run_group+lane][1]++;
          end
          if (error_re < 0) error_re = -error_re;
          if (error_im < 0) error_im = -error_im;
          if (error_re > worst || error_im > worst) begin
            worst = (error_re > error_im) ? error_re : error_im;
            worst_frame = index;
            worst_bin = 4 * run_group + lane;
          end
          compared++;
          if (error_re > TOLERANCE || error_im > TOLERANCE) begin
            fail($sformatf(
                 "frame %0d bin %0d: got (%0d, %0d), model (%.2f, %.2f)",
                 index,
                 4 * run_group + lane,
                 got_re[slot],
                 got_im[slot],
                 want_re,
                 want_im
                 ));
          end
        end
        if (run_group == 0) got_count[index]++;
      end
      run_group = (run_group + 1) % 8;
    end else if (!rst_n) begin
      run_group = 0;
    end else if (run_group != 0) begin
      fail("bin frame interrupted");
      run_group = 0;
    end
  end

  // FINAL CHECKS
  function automatic real bin_power(int lo, int hi, int bin);
    real sum = 0.0;
    for (int index = lo; index <= hi; index++) begin
      sum += real'(got_re[index*NUM_BINS+bin]) ** 2 + real'(got_im[index*NUM_BINS+bin]) ** 2;
    end
    return sum / real'(hi - lo + 1);
  endfunction

  task automatic final_checks();
    int  fd;
    int  code;
    int  lo;
    int  hi;
    int  bin;
    int  kind;
    real reference;
    real level;
    real worst_ripple = 0.0;
    real worst_stop = -300.0;
    int  pass_checks = 0;
    int  stop_checks = 0;
    int  delivered = 0;

    // every required frame exactly once
    for (int index = 0; index < frames; index++) begin
      if (got_count[index] > 1)
        fail($sformatf("frame %0d delivered %0d times", index, got_count[index]));
      if (frame_flags[index][1] && got_count[index] == 0) begin
        fail($sformatf("frame %0d never delivered", index));
      end
      if (got_count[index] > 0) delivered++;
    end

    // pass band and stop band
    fd = $fopen({outdir, "/checks.txt"}, "r");
    if (fd == 0) $fatal(1, "checks.txt missing");
    while ($fscanf(
        fd, "%d %d %d %d %f", lo, hi, bin, kind, reference
    ) == 5) begin
      for (int index = lo; index <= hi; index++) begin
        if (got_count[index] == 0) fail($sformatf("measurement frame %0d missing", index));
      end
      level = 10.0 * $log10(bin_power(lo, hi, bin) / reference + 1.0e-30);
      if (kind == 0) begin
        pass_checks++;
        if ((level < 0 ? -level : level) > worst_ripple)
          worst_ripple = (level < 0 ? -level : level);
        if (level > RIPPLE_DB || level < -RIPPLE_DB) begin
          fail($sformatf("pass band: bin %0d at %.3f dB (frames %0d to %0d)", bin, level, lo, hi));
        end
      end else begin
        stop_checks++;
        if (level > worst_stop) worst_stop = level;
        if (level > STOP_DB) begin
          fail($sformatf("stop band: bin %0d at %.1f dB (frames %0d to %0d)", bin, level, lo, hi));
        end
      end
    end
    $fclose(fd);
    if (pass_checks == 0 || stop_checks == 0) fail("no band checks read");

    // frame-number-to-tick mapping from the impulse response centre
    begin
      real weight = 0.0;
      real moment = 0.0;
      real centre;
      for (int index = impulse_lo; index <= impulse_hi; index++) begin
        real magnitude;
        magnitude = $sqrt(real'(got_re[index*NUM_BINS]) ** 2 + real'(got_im[index*NUM_BINS]) ** 2);
        weight += magnitude;
        moment += magnitude * (16.0 * index - 255.5);
      end
      centre = moment / weight;
      $display("impulse at relative tick %0d, response centre %.2f", impulse_tick, centre);
      if (centre - impulse_tick > CENTRE_TICKS || impulse_tick - centre > CENTRE_TICKS) begin
        fail("frame number does not map to 16 f + 15 - 255.5");
      end
    end

    $display("compared %0d bins in %0d frames, worst error %.3f LSB (frame %0d bin %0d)", compared,
             delivered, worst, worst_frame, worst_bin);
    $display("pass band: %0d checks, worst %.4f dB; stop band: %0d checks, worst %.1f dB",
             pass_checks, worst_ripple, stop_checks, worst_stop);
    $display("%0d saturated rails, latency %0d cycles", saturated, latency);

    // no bias in any bin
    begin
      real   mean;
      real   worst_mean = 0.0;
      string worst_rail = "";
      for (int bin = 0; bin < NUM_BINS; bin++) begin
        for (int part = 0; part < 2; part++) begin
          string rail;
          rail = $sformatf("bin %0d %s", bin, (part == 0) ? "re" : "im");
          if (error_count[bin][part] < BIAS_MIN_OUTPUTS) begin
            fail($sformatf(
                 "%s: mean error taken over %0d outputs only", rail, error_count[bin][part]));
            continue;
          end
          mean = error_sum[bin][part] / real'(error_count[bin][part]);
          if ((mean < 0 ? -mean : mean) > (worst_mean < 0 ? -worst_mean : worst_mean)) begin
            worst_mean = mean;
            worst_rail = rail;
          end
          if (mean > BIAS_LIMIT || mean < -BIAS_LIMIT) begin
            fail($sformatf(
                 "%s: mean error %.4f LSB over %0d outputs", rail, mean, error_count[bin][part]));
          end
        end
      end
      $display("largest mean error %.4f LSB (%s)", worst_mean, worst_rail);
    end
    if (compared == 0) fail("no output compared");
    if (saturated == 0) fail("saturation never exercised");
  endtask

  initial begin
    wait (cycles > 0);
    wait (cycle == cycles + 64);
    final_checks();
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(3.0 * MAX_CYCLES * 1.2);
    $fatal(1, "watchdog expired");
  end

endmodule
