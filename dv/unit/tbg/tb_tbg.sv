// Testbench of the test burst generator: shaped samples against the model, stops and bit errors.
`timescale 1ns / 1ps
module tb_tbg;
  import jh_pkg::*;

  localparam int BIN_MAX = (1 << (BIN_W - 1)) - 1;
  localparam int KIND_SENT = 0;
  localparam int KIND_LATE = 1;
  localparam int KIND_ABORT = 2;
  localparam int KIND_DP_RESET = 3;
  localparam int KIND_RELEASE = 4;
  localparam int KIND_NO_CONTEXT = 5;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_in_n = 1'b1;
  logic rst_n;
  logic dp_hold = 1'b0;
  always #5 clk = ~clk;

  jh_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_n)
  );

  // DUT PORTS
  logic start = 0, clear = 0, abort = 0;
  jh_tbg_burst_t burst = '0;
  jh_tbg_status_t status;
  logic chan_valid = 0;
  jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_bins = '0;
  logic out_valid;
  jh_bin_sample_t [BINS_PER_CYCLE-1:0] out_bins;
  logic arm_valid = 0;
  jh_arm_t arm = '0;
  logic release_valid = 0;
  logic [CTX_W-1:0] release_ctx = '0;
  logic [NUM_LANES-1:0] llr_valid = '0;
  jh_llr_group_t [NUM_LANES-1:0] llr = '0;

  jh_tbg dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dp_hold               (dp_hold),
      .host_tbg_start        (start),
      .host_tbg_clear        (clear),
      .host_tbg_abort        (abort),
      .host_tbg_burst        (burst),
      .tbg_host_status       (status),
      .chan_tbg_valid        (chan_valid),
      .chan_tbg_bins         (chan_bins),
      .tbg_select_valid      (out_valid),
      .tbg_select_bins       (out_bins),
      .plan_all_arm_valid    (arm_valid),
      .plan_all_arm          (arm),
      .plan_all_release_valid(release_valid),
      .plan_all_release_ctx  (release_ctx),
      .demap_all_valid       (llr_valid),
      .demap_all_llr         (llr)
  );

  int errors = 0;
  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // BURST FROM THE MODEL
  int fd;
  int kind, length, rate, bin, level, fixed, n_samples, n_symbols, n_bits, n_channel_flips;
  int modulation, bits_per_sym, extra_llrs, mixed_groups;
  logic [47:0] start_tick;
  logic [31:0] offset, pattern, flip;
  logic [63:0] preamble;
  logic signed [31:0] model_re[logic [BIN_FRAME_W-1:0]];
  logic signed [31:0] model_im[logic [BIN_FRAME_W-1:0]];
  logic [BIN_FRAME_W-1:0] first_frame, last_frame;
  int model_symbols[$];
  string payload;
  int channel_flips[$];

  function automatic bit read_burst();
    int n;
    logic [BIN_FRAME_W-1:0] f;
    int re, im, value;
    n = $fscanf(
        fd,
        "%d %h %d %d %d %h %d %d %h %h %h %d %d %d %d %d %d %d\n",
        kind,
        start_tick,
        length,
        rate,
        bin,
        offset,
        level,
        fixed,
        pattern,
        preamble,
        flip,
        n_samples,
        n_symbols,
        n_bits,
        n_channel_flips,
        modulation,
        extra_llrs,
        mixed_groups
    );
    if (n != 18) return 0;
    bits_per_sym = modulation + 2;
    model_re.delete();
    model_im.delete();
    model_symbols.delete();
    channel_flips.delete();
    for (int i = 0; i < n_samples; i++) begin
      if ($fscanf(fd, "%h %d %d\n", f, re, im) != 3) $fatal(1, "short sample list");
      model_re[f] = re;
      model_im[f] = im;
      if (i == 0) first_frame = f;
      last_frame = f;
    end
    for (int i = 0; i < n_symbols; i++) begin
      if ($fscanf(fd, "%d\n", value) != 1) $fatal(1, "short symbol list");
      model_symbols.push_back(value);
    end
    if ($fscanf(fd, "%s\n", payload) != 1 || payload.len() != n_bits) $fatal(1, "payload bits");
    for (int i = 0; i < n_channel_flips; i++) begin
      if ($fscanf(fd, "%d\n", value) != 1) $fatal(1, "short channel error list");
      channel_flips.push_back(value);
    end
    return 1;
  endfunction

  // CHANNELIZER STREAM
  // Eight cycles per frame, bins 4g to 4g+3 in cycle g, random data that sometimes sits
  // near full scale to reach the adder's saturation.
  logic [BIN_FRAME_W-1:0] chan_frame = '0;
  int chan_group = 0;
  bit chan_on = 0;
  bit chan_full_scale = 0;

  function automatic logic signed [BIN_W-1:0] chan_value();
    if (chan_full_scale && $urandom_range(3) == 0)
      return $urandom_range(1) ? BIN_MAX : -BIN_MAX - 1;
    return BIN_W'($signed($urandom_range(4000)) - 2000);
  endfunction

  always @(negedge clk) begin
    if (chan_on) begin
      chan_valid = 1;
      for (int lane = 0; lane < BINS_PER_CYCLE; lane++) begin
        chan_bins[lane].frame = chan_frame;
        chan_bins[lane].bin = BIN_IDX_W'(4 * chan_group + lane);
        chan_bins[lane].data.re = chan_value();
        chan_bins[lane].data.im = chan_value();
      end
      chan_group = (chan_group + 1) % BIN_FRAME_CYCLES;
      if (chan_group == 0) chan_frame = chan_frame + 1;
    end else begin
      chan_valid = 0;
    end
  end

  // OUTPUT CHECK
  // A sample of the burst's bin is expected to carry the model's sample while adding is
  // allowed, and every other sample passes unchanged.
  bit adding_allowed = 0;
  int added = 0;
  int unexpected = 0;
  logic [BIN_FRAME_W-1:0] last_added_frame;

  function automatic logic signed [BIN_W-1:0] saturate(int value);
    if (value > BIN_MAX) return BIN_MAX;
    if (value < -BIN_MAX - 1) return -BIN_MAX - 1;
    return BIN_W'(value);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid !== chan_valid) fail("valid changed by the adder");
      for (int lane = 0; lane < BINS_PER_CYCLE; lane++) begin
        jh_bin_sample_t want;
        want = chan_bins[lane];
        if (chan_valid && adding_allowed && chan_bins[lane].bin == BIN_IDX_W'(bin)
            && model_re.exists(
                chan_bins[lane].frame
            )) begin
          want.data.re = saturate(int'(chan_bins[lane].data.re) + model_re[chan_bins[lane].frame]);
          want.data.im = saturate(int'(chan_bins[lane].data.im) + model_im[chan_bins[lane].frame]);
          added++;
          last_added_frame = chan_bins[lane].frame;
        end
        if (chan_valid && out_bins[lane] !== want) begin
          unexpected++;
          if (unexpected < 10)
            fail($sformatf(
                 "bin %0d frame %h: %0d %0d, expected %0d %0d",
                 chan_bins[lane].bin,
                 chan_bins[lane].frame,
                 int'($signed(
                     out_bins[lane].data.re
                 )),
                 int'($signed(
                     out_bins[lane].data.im
                 )),
                 int'($signed(
                     want.data.re
                 )),
                 int'($signed(
                     want.data.im
                 ))
                 ));
        end
      end
    end
  end

  // SENT BITS
  // The model's symbols and payload are unflipped, and the flip is applied here.
  function automatic bit flip_bit(int n);
    return flip[n%32];
  endfunction

  function automatic logic [MAX_BITS_PER_SYM-1:0] sent_symbol(int k);
    logic [MAX_BITS_PER_SYM-1:0] bits;
    bits = MAX_BITS_PER_SYM'(model_symbols[k]);
    if (k >= PREAMBLE_LEN) begin
      for (int j = 0; j < bits_per_sym; j++) begin
        bits[j] ^= flip_bit(bits_per_sym * (k - PREAMBLE_LEN) + j);
      end
    end
    return bits;
  endfunction

  function automatic int flipped_in_burst(int payload_bits);
    logic [31:0] tail_mask;
    tail_mask = (32'd1 << (payload_bits % 32)) - 1;
    return (payload_bits / 32) * $countones(flip) + $countones(flip & tail_mask);
  endfunction

  // SYMBOL CHECK
  // Every symbol's bits against the model's, and a count of the payload bits that the
  // generator sent inverted.
  int symbol_count = 0;
  int bits_inverted = 0;
  always @(posedge clk) begin
    if (rst_n && dut.symbols_advance && dut.symbols_valid && dut.running_q) begin
      logic [MAX_BITS_PER_SYM-1:0] want;
      if (symbol_count >= model_symbols.size()) begin
        fail("more symbols than the burst holds");
      end else begin
        want = sent_symbol(symbol_count);
        if (dut.symbols_bits !== want || dut.symbols_preamble !== (symbol_count < PREAMBLE_LEN))
          fail($sformatf(
               "symbol %0d bits %h preamble %0d, expected %h",
               symbol_count,
               dut.symbols_bits,
               dut.symbols_preamble,
               want
               ));
        if (symbol_count >= PREAMBLE_LEN)
          bits_inverted += $countones(
              dut.symbols_bits ^ MAX_BITS_PER_SYM'(model_symbols[symbol_count])
          );
      end
      symbol_count++;
    end
  end

  // NO-CONTEXT CHECK
  // Without a matching arm the checker gives up in the cycle that presents the first frame
  // with its newest sample at or past S, and shows it from the next cycle.
  bit watch_give_up = 0;
  bit give_up_due = 0;
  int give_ups = 0;
  always @(posedge clk) begin
    if (watch_give_up) begin
      if (give_up_due) begin
        if (!status.checked || !status.no_context || status.checking)
          fail("checker did not give up on the frame that reached the start tick");
        else give_ups++;
        give_up_due   = 0;
        watch_give_up = 0;
      end else begin
        if (status.checked || !status.checking)
          fail("checker finished before a frame reached the start tick");
        if (chan_valid && {chan_bins[0].frame, 4'd0} >= start_tick) give_up_due = 1;
      end
    end
  end

  // COMMANDS
  task automatic pulse_start();
    burst.start_tick = start_tick;
    burst.length = LEN_W'(length);
    burst.rate = jh_rate_e'(rate);
    burst.modulation = jh_mod_e'(modulation);
    burst.bin = BIN_IDX_W'(bin);
    burst.offset = offset;
    burst.level = TBG_LEVEL_W'(level);
    burst.fixed = fixed[0];
    burst.pattern = pattern;
    burst.flip = flip;
    burst.preamble = preamble;
    start = 1;
    clear = 1;
    @(negedge clk);
    start = 0;
    clear = 0;
  endtask

  task automatic send_arm(logic [CTX_W-1:0] ctx, int arm_bin, logic [47:0] open_tick,
                          logic [47:0] close_tick);
    arm_valid = 1;
    arm = '0;
    arm.ctx = ctx;
    arm.entry.bin = BIN_IDX_W'(arm_bin);
    arm.open_tick = open_tick;
    arm.close_tick = close_tick;
    @(negedge clk);
    arm_valid = 0;
  endtask

  // Soft bits of the followed context on its lane, mixed with groups of other contexts. The
  // signs carry the sent bits, with the listed channel errors on top, and LLRs past the
  // payload carry random signs. A group holds one symbol's m LLRs, or 1 to 4 at random
  // when the burst asks for mixed groups, and the slots past its count hold noise.
  function automatic int next_group_size(int remaining);
    int most;
    most = remaining < MAX_BITS_PER_SYM ? remaining : MAX_BITS_PER_SYM;
    if (!mixed_groups) return remaining < bits_per_sym ? remaining : bits_per_sym;
    return $urandom_range(1, most);
  endfunction

  task automatic send_llrs(logic [CTX_W-1:0] ctx, int total, bit mark_last, output int wrong);
    int channel_next = 0;
    int n = 0;
    int lane_of_ctx;
    lane_of_ctx = int'(ctx[5:4]);
    wrong = 0;
    while (n < total) begin
      int size;
      size = next_group_size(total - n);
      llr_valid = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ($urandom_range(2) == 0) begin
          llr_valid[lane] = 1;
          llr[lane] = '0;
          llr[lane].ctx = {2'(lane), 4'($urandom_range(15))};
          if (llr[lane].ctx == ctx) llr[lane].ctx[0] = ~ctx[0];
          llr[lane].count = 3'($urandom_range(2, 4));
          for (int b = 0; b < MAX_BITS_PER_SYM; b++) llr[lane].llr[b] = 6'($urandom_range(63));
        end
      end
      llr_valid[lane_of_ctx] = 1;
      llr[lane_of_ctx] = '0;
      llr[lane_of_ctx].ctx = ctx;
      llr[lane_of_ctx].count = 3'(size);
      llr[lane_of_ctx].first = n == 0;
      llr[lane_of_ctx].last = mark_last && n + size == total;
      for (int b = 0; b < MAX_BITS_PER_SYM; b++) begin
        bit value;
        if (b >= size) begin
          llr[lane_of_ctx].llr[b] = 6'($urandom_range(63));
          continue;
        end
        if (n < n_bits) begin
          value = (payload[n] == "1") ^ flip_bit(n);
          if (channel_next < channel_flips.size() && channel_flips[channel_next] == n) begin
            value = !value;
            channel_next++;
          end
          wrong += int'(value != (payload[n] == "1"));
        end else begin
          value = 1'($urandom_range(1));
          wrong++;
        end
        // a zero LLR reads as bit 0
        llr[lane_of_ctx].llr[b] = value ? 6'(-$urandom_range(1, 31)) : 6'($urandom_range(0, 31));
        n++;
      end
      @(negedge clk);
      llr_valid = '0;
      repeat ($urandom_range(2)) @(negedge clk);
    end
  endtask

  // TEST SEQUENCE
  int bursts_run = 0;
  int total_added = 0;
  int checked_by_mod  [3] = '{0, 0, 0};
  initial begin
    int ctx;
    int llrs, errors_expected, flipped_count, give_ups_before;
    logic [CTX_W-1:0] ctx_before;
    logic [47:0] symbol_ticks;
    fd = $fopen("bursts.txt", "r");
    if (fd == 0) $fatal(1, "bursts.txt missing");
    #1 rst_in_n = 0;
    repeat (4) @(negedge clk);
    rst_in_n = 1;
    while (!rst_n) @(negedge clk);
    @(negedge clk);

    while (read_burst()) begin
      bursts_run++;
      symbol_ticks = 48'(125 * (8 >> rate) / 3 + 1);
      chan_full_scale = bursts_run % 2 == 0;
      added = 0;
      symbol_count = 0;
      bits_inverted = 0;
      chan_on = 0;
      repeat (3) @(negedge clk);
      chan_frame = kind == KIND_LATE ? first_frame + 5 : first_frame - 12;
      chan_group = 0;
      adding_allowed = kind != KIND_LATE;
      pulse_start();
      if (!status.armed || status.sending || status.sent || status.stopped || status.checked
          || status.no_context)
        fail("status after START");
      ctx_before = status.check_ctx;
      give_ups_before = give_ups;
      ctx = $urandom_range(63);

      // Arms that the checker must pass over, then the burst's own. They all come before the
      // first frame, as in the hub, where arms lead their apertures.
      send_arm(6'(ctx ^ 1), (bin + 1) % 32, start_tick - 100, start_tick + 100);
      send_arm(6'(ctx ^ 2), bin, start_tick + 1, start_tick + 1000);
      send_arm(6'(ctx ^ 3), bin, start_tick - 1000, start_tick - 1);
      if (kind != KIND_NO_CONTEXT) begin
        send_arm(6'(ctx), bin, start_tick - 64, start_tick + 64 * symbol_ticks * 48'(length));
        send_arm(6'(ctx ^ 4), bin, start_tick - 64, start_tick + 1000);
      end
      watch_give_up = kind == KIND_NO_CONTEXT;
      chan_on = 1;
      repeat (2) @(negedge clk);
      if (!status.checking) fail("checker not following");

      case (kind)
        KIND_LATE: begin
          repeat (40) @(negedge clk);
          if (!status.stopped || status.armed || status.sending || added != 0)
            fail("late burst not stopped before its first sample");
        end
        KIND_ABORT, KIND_DP_RESET: begin
          while (added < n_samples / 2) @(negedge clk);
          if (!status.sending) fail("burst not sending half way");
          @(negedge clk);
          adding_allowed = 0;
          if (kind == KIND_ABORT) begin
            abort = 1;
            @(negedge clk);
            abort = 0;
          end else begin
            dp_hold = 1;
            repeat (20) @(negedge clk);
            dp_hold = 0;
          end
          repeat (200) @(negedge clk);
          if (!status.stopped || status.sending || status.sent) fail("burst not stopped");
          if (kind == KIND_ABORT && status.checking) fail("checker not stopped by ABORT");
        end
        default: begin
          while (!status.sent) begin
            @(negedge clk);
            if (chan_frame > last_frame + 10) begin
              fail("burst not sent");
              break;
            end
          end
          repeat (20) @(negedge clk);
          if (added != n_samples)
            fail($sformatf("%0d samples added, the model has %0d", added, n_samples));
          if (symbol_count != n_symbols)
            fail($sformatf("%0d symbols taken, the burst has %0d", symbol_count, n_symbols));
          flipped_count = flipped_in_burst(n_bits);
          if (bits_inverted != flipped_count)
            fail($sformatf(
                 "%0d payload bits sent inverted, the specification's count is %0d",
                 bits_inverted,
                 flipped_count
                 ));
          if (status.stopped || status.armed || status.sending) fail("status after the burst");
        end
      endcase

      // no context
      if (kind == KIND_NO_CONTEXT) begin
        if (give_ups != give_ups_before + 1 || watch_give_up) fail("checker did not give up");
        if (!status.checked || !status.no_context || status.checking || status.bits != 0
            || status.errors != 0 || status.check_ctx !== ctx_before)
          fail("status after a burst with no context");
      end else if (status.no_context) begin
        fail("NO_CONTEXT with a context armed");
      end

      // bit errors
      if (kind == KIND_SENT || kind == KIND_RELEASE) begin
        llrs = kind == KIND_SENT ? n_bits + extra_llrs
            : bits_per_sym * ((length - PREAMBLE_LEN) / 2);
        send_llrs(6'(ctx), llrs, kind == KIND_SENT, errors_expected);
        repeat (3) @(negedge clk);
        if (kind == KIND_RELEASE) begin
          if (status.checked) fail("checker finished before the release");
          release_valid = 1;
          release_ctx   = 6'(ctx ^ 5);
          @(negedge clk);
          release_ctx = 6'(ctx);
          @(negedge clk);
          release_valid = 0;
          repeat (3) @(negedge clk);
        end
        if (!status.checked || status.checking) fail("checker did not finish");
        if (status.check_ctx !== 6'(ctx)) fail("checker followed the wrong context");
        if (status.bits !== 32'(llrs) || status.errors !== 32'(errors_expected))
          fail($sformatf(
               "checker counted %0d bits %0d errors, expected %0d and %0d",
               status.bits,
               status.errors,
               llrs,
               errors_expected
               ));
        if (kind == KIND_SENT && channel_flips.size() == 0 && extra_llrs == 0
            && errors_expected != flipped_in_burst(
                n_bits
            ))
          fail("a clean channel's error count differs from the specification's count");
        checked_by_mod[modulation]++;
      end
      total_added += added;
      if (unexpected != 0) fail($sformatf("%0d output samples differ", unexpected));
      unexpected = 0;
    end
    if (bursts_run < 27) fail("bursts missing");
    if (give_ups != 3) fail("bursts without a context missing");
    for (int m = 0; m < 3; m++) if (checked_by_mod[m] < 3) fail("checked bursts missing");
    $display("%0d bursts, %0d samples added in all", bursts_run, total_added);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "watchdog");
  end

endmodule
