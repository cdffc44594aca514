// Hold buffer testbench against a behavioural model of every context.
module tb_hold;
  import jh_pkg::*;

  localparam int START_OFFSET = 2 * PREAMBLE_LEN - HOLD_HISTORY;
  localparam int DETECT_LATENCY = 2;  // outcome to the first ready cycle, beyond the input register
  localparam int SEARCH_STEPS_MAX = 255;
  localparam int WINDOW_SAMPLES = 2 * PREAMBLE_LEN;
  localparam int RRC_LEAD = 17;  // wideband writer ahead of the newest RRC position
  localparam int SOB_LEAD = 8;  // wideband samples written during the search's own latency
  localparam int ACQ_SPACING = 2;
  localparam int ACQ_LATENCY = 64;

  logic                                                clk = 1'b0;
  logic                                                rst_n;

  logic            [NUM_PIPES-1:0]                     select_hold_valid;
  jh_wide_sample_t [NUM_PIPES-1:0]                     select_hold_sample;
  logic            [NUM_PIPES-1:0]                     sob_all_outcome_valid;
  jh_outcome_t     [NUM_PIPES-1:0]                     sob_all_outcome;
  logic                                                plan_all_release_valid;
  logic            [    CTX_W-1:0]                     plan_all_release_ctx;
  logic            [NUM_PIPES-1:0]                     loops_hold_pop_valid;
  logic            [NUM_PIPES-1:0][        SLOT_W-1:0] loops_hold_pop_slot;
  logic            [NUM_PIPES-1:0][SLOTS_PER_PIPE-1:0] hold_loops_ready;
  logic            [NUM_PIPES-1:0]                     hold_loops_valid;
  jh_wide_sample_t [NUM_PIPES-1:0]                     hold_loops_sample;

  jh_hold dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .select_hold_valid     (select_hold_valid),
      .select_hold_sample    (select_hold_sample),
      .sob_all_outcome_valid (sob_all_outcome_valid),
      .sob_all_outcome       (sob_all_outcome),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .loops_hold_pop_valid  (loops_hold_pop_valid),
      .loops_hold_pop_slot   (loops_hold_pop_slot),
      .hold_loops_ready      (hold_loops_ready),
      .hold_loops_valid      (hold_loops_valid),
      .hold_loops_sample     (hold_loops_sample)
  );

  always #5 clk = ~clk;

  // CONTEXT MODEL
  typedef enum int {
    CTX_IDLE,
    CTX_FEED,
    CTX_CLOSED
  } phase_e;

  phase_e phase[NUM_CTX];
  int epoch[NUM_CTX];
  int length[NUM_CTX];  // samples in the feed
  int write_next[NUM_CTX];
  int read_index[NUM_CTX];
  bit active[NUM_CTX];
  bit decided[NUM_CTX];
  int decide_at[NUM_CTX];  // write index at which the outcome comes
  int decide_gap[NUM_CTX];  // samples from m0 to the writer at the outcome
  bit will_miss[NUM_CTX];
  int load_at[NUM_CTX];  // cycle at which a detection takes effect
  int load_index[NUM_CTX];
  bit popped[NUM_CTX];  // the read index steps one cycle after the pop
  int start_index[NUM_CTX];
  int pop_from[NUM_CTX];  // first cycle the loops may pop
  int last_write[NUM_CTX];
  int last_pop[NUM_CTX];
  int idle_until[NUM_CTX];
  int release_at[NUM_CTX];
  int read_stop[NUM_CTX];  // index at which the loops stop popping, -1 at the feed end
  int stop_after[NUM_CTX];  // samples the loops read from m0, -1 for all

  // expected pops, one queue per pipe
  typedef struct {
    int cycle;
    int ctx;
    int index;
    int epoch;
    int stored;  // index of the sample in the word, -1 where a write of the pop cycle decides
  } expect_t;
  expect_t expected[NUM_PIPES][$];

  string mode;
  int cycle;
  int errors;
  int pops_checked;
  int detections;
  int misses;
  int releases;
  int releases_unread;
  int max_level;
  int max_first_level;  // writer ahead of m0 when a detection takes effect
  int total_cycles;
  int acq_free;  // next cycle the modelled acquisition takes a detection
  int max_lap;  // writer ahead of a stopped reader
  int resume_ctx;  // overrun: the context whose reader pops again after a lap
  int overwritten_pops;

  function automatic jh_bin_cplx_t sample_data(int ctx, int index, int ep);
    jh_bin_cplx_t value;
    int unsigned  hash;
    int unsigned  mixed;
    hash = (ctx * 32'h9e3779b1) ^ (index * 32'h85ebca6b) ^ (ep * 32'hc2b2ae35);
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h2c1b3c6d;
    hash = hash ^ (hash >> 12);
    mixed = hash * 32'h297a2d39;
    mixed = mixed ^ (mixed >> 16);
    value.re = hash[BIN_W-1:0];
    value.im = mixed[BIN_W-1:0];
    return value;
  endfunction

  // m0 of a detection, the first wideband sample the loops' matched filter takes
  function automatic int first_index(int start);
    return ((start + START_OFFSET) * 125) / 96 - MF_HISTORY;
  endfunction

  // a start index whose m0 lies gap samples behind the writer
  function automatic int start_for_gap(int writer, int gap);
    int start;
    start = ((writer - gap + MF_HISTORY) * 96) / 125 - START_OFFSET;
    if (start < 0) start = 0;
    return start;
  endfunction

  function automatic bit model_ready(int ctx);
    return active[ctx] && (read_index[ctx] < write_next[ctx]);
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // CHECKS AT EACH NEGATIVE EDGE
  task automatic check_outputs();
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int slot = 0; slot < SLOTS_PER_PIPE; slot++) begin
        int ctx = pipe * SLOTS_PER_PIPE + slot;
        if (hold_loops_ready[pipe][slot] !== model_ready(ctx)) begin
          fail($sformatf(
               "ready of context %0d is %b, model %b (read %0d write %0d active %b)",
               ctx,
               hold_loops_ready[pipe][slot],
               model_ready(
                   ctx
               ),
               read_index[ctx],
               write_next[ctx],
               active[ctx]
               ));
        end
      end
      if (expected[pipe].size() > 0 && expected[pipe][0].cycle == cycle) begin
        expect_t item = expected[pipe].pop_front();
        jh_bin_cplx_t want = sample_data(item.ctx, item.stored, item.epoch);
        if (item.stored != item.index) overwritten_pops++;
        if (hold_loops_valid[pipe] !== 1'b1) begin
          fail($sformatf("pipe %0d: no sample %0d cycles after the pop", pipe, HOLD_READ_LATENCY));
        end else if (hold_loops_sample[pipe].ctx != CTX_W'(item.ctx) ||
                     hold_loops_sample[pipe].index != SAMPLE_IDX_W'(item.index) ||
                     (item.stored >= 0 && (hold_loops_sample[pipe].data != want ||
                     hold_loops_sample[pipe].last != (item.stored == length[item.ctx] - 1)))) begin
          fail($sformatf(
               "pipe %0d: got ctx %0d index %0d data %h, want ctx %0d index %0d data %h",
               pipe,
               hold_loops_sample[pipe].ctx,
               hold_loops_sample[pipe].index,
               hold_loops_sample[pipe].data,
               item.ctx,
               item.index,
               want
               ));
        end
        pops_checked++;
      end else if (hold_loops_valid[pipe] !== 1'b0) begin
        fail($sformatf("pipe %0d: unexpected output valid", pipe));
      end
    end
  endtask

  // MODEL UPDATE FROM THE INPUTS OF THE CYCLE THAT JUST ENDED
  task automatic apply_inputs();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (popped[ctx]) begin
        read_index[ctx]++;
        popped[ctx] = 1'b0;
      end
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (load_at[ctx] == cycle) begin
        active[ctx] = 1'b1;
        read_index[ctx] = load_index[ctx];
        if (write_next[ctx] - read_index[ctx] > max_first_level) begin
          max_first_level = write_next[ctx] - read_index[ctx];
        end
        load_at[ctx] = -1;
      end
    end
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      int written_ctx;
      written_ctx = -1;
      if (select_hold_valid[pipe]) begin
        int ctx = select_hold_sample[pipe].ctx;
        write_next[ctx] = select_hold_sample[pipe].index + 1;
        written_ctx = ctx;
      end
      if (sob_all_outcome_valid[pipe]) begin
        int ctx = sob_all_outcome[pipe].ctx;
        if (sob_all_outcome[pipe].detected) begin
          load_at[ctx] = cycle + DETECT_LATENCY;
          load_index[ctx] = first_index(sob_all_outcome[pipe].start_index);
          if (stop_after[ctx] >= 0) read_stop[ctx] = load_index[ctx] + stop_after[ctx];
        end else begin
          active[ctx] = 1'b0;
        end
      end
      if (loops_hold_pop_valid[pipe]) begin
        int ctx = pipe * SLOTS_PER_PIPE + loops_hold_pop_slot[pipe];
        int index = read_index[ctx];
        int stored = index;
        // A lapped word holds the newest sample written to it.
        if (write_next[ctx] - index > HOLD_DEPTH) begin
          stored = index + HOLD_DEPTH * ((write_next[ctx] - 1 - index) / HOLD_DEPTH);
          if (written_ctx == ctx && stored == write_next[ctx] - 1) stored = -1;
        end
        expected[pipe].push_back('{cycle + HOLD_READ_LATENCY - 1, ctx, index, epoch[ctx], stored});
        popped[ctx] = 1'b1;
      end
    end
    if (plan_all_release_valid) begin
      active[plan_all_release_ctx] = 1'b0;
    end
    // The backlog counts the samples the loops will still read.
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      int read_end = write_next[ctx];
      if (read_stop[ctx] >= 0 && read_stop[ctx] < read_end) read_end = read_stop[ctx];
      if (active[ctx] && read_end - read_index[ctx] > max_level) begin
        max_level = read_end - read_index[ctx];
      end
      if (active[ctx] && read_stop[ctx] >= 0 && write_next[ctx] - read_index[ctx] > max_lap) begin
        max_lap = write_next[ctx] - read_index[ctx];
      end
    end
  endtask

  // STIMULUS
  task automatic start_context(int ctx, int feed_length, bit miss, int gap);
    phase[ctx] = CTX_FEED;
    epoch[ctx]++;
    length[ctx] = feed_length;
    write_next[ctx] = 0;
    decided[ctx] = 1'b0;
    will_miss[ctx] = miss;
    decide_gap[ctx] = gap;
    decide_at[ctx] = first_index(0) + gap + ((mode == "random") ? $urandom_range(200) : 0);
    last_write[ctx] = -100;
    release_at[ctx] = -1;
    pop_from[ctx] = -1;
    read_stop[ctx] = -1;
    stop_after[ctx] = -1;
  endtask

  // Releases wait for the read latency of the last pop, so no sample is in flight.
  function automatic int pick_release();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (phase[ctx] != CTX_IDLE && release_at[ctx] >= 0 && cycle >= release_at[ctx] &&
          cycle - last_pop[ctx] > HOLD_READ_LATENCY && load_at[ctx] < 0) begin
        return ctx;
      end
    end
    return -1;
  endfunction

  task automatic drive_inputs(int write_percent, int pop_percent);
    int released;
    select_hold_valid = '0;
    sob_all_outcome_valid = '0;
    loops_hold_pop_valid = '0;
    plan_all_release_valid = 1'b0;

    // one release per cycle over the whole block
    released = pick_release();
    if (released >= 0) begin
      plan_all_release_valid = 1'b1;
      plan_all_release_ctx   = CTX_W'(released);
      if (active[released] && read_index[released] < write_next[released]) begin
        releases_unread++;
      end
      phase[released] = CTX_IDLE;
      release_at[released] = -1;
      idle_until[released] = cycle + 5 + $urandom_range(200);
      releases++;
    end

    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      int first = $urandom_range(SLOTS_PER_PIPE - 1);

      // start idle contexts
      if (mode == "random") begin
        for (int slot = 0; slot < SLOTS_PER_PIPE; slot++) begin
          int ctx = pipe * SLOTS_PER_PIPE + slot;
          if (phase[ctx] == CTX_IDLE && ctx != released && cycle >= idle_until[ctx] &&
              $urandom_range(
                  99
              ) < 2) begin
            start_context(ctx, 600 + $urandom_range(1400), $urandom_range(99) < 20,
                          40 + $urandom_range(340));
          end
        end
      end

      // one sample per pipe, each context at most once per 8 cycles as at 16 Msym/s
      for (int step = 0; step < SLOTS_PER_PIPE; step++) begin
        int slot = (first + step) % SLOTS_PER_PIPE;
        int ctx = pipe * SLOTS_PER_PIPE + slot;
        if (!select_hold_valid[pipe] && phase[ctx] == CTX_FEED &&
            cycle - last_write[ctx] >= SLOTS_PER_PIPE && $urandom_range(
                99
            ) < write_percent) begin
          select_hold_valid[pipe] = 1'b1;
          select_hold_sample[pipe].ctx = CTX_W'(ctx);
          select_hold_sample[pipe].index = SAMPLE_IDX_W'(write_next[ctx]);
          select_hold_sample[pipe].last = write_next[ctx] == length[ctx] - 1;
          select_hold_sample[pipe].data = sample_data(ctx, write_next[ctx], epoch[ctx]);
          last_write[ctx] = cycle;
          if (write_next[ctx] == length[ctx] - 1) begin
            phase[ctx] = CTX_CLOSED;
          end
        end
      end

      // one outcome per pipe
      for (int slot = 0; slot < SLOTS_PER_PIPE; slot++) begin
        int ctx = pipe * SLOTS_PER_PIPE + slot;
        if (!sob_all_outcome_valid[pipe] && phase[ctx] != CTX_IDLE && !decided[ctx] &&
            ctx != released && write_next[ctx] >= decide_at[ctx]) begin
          int start = start_for_gap(write_next[ctx], decide_gap[ctx]);
          sob_all_outcome_valid[pipe] = 1'b1;
          sob_all_outcome[pipe].ctx = CTX_W'(ctx);
          sob_all_outcome[pipe].detected = !will_miss[ctx];
          sob_all_outcome[pipe].start_index = will_miss[ctx] ? SAMPLE_IDX_W'($urandom) :
              SAMPLE_IDX_W'(start);
          decided[ctx] = 1'b1;
          start_index[ctx] = start;
          if (will_miss[ctx]) begin
            misses++;
            release_at[ctx] = cycle + 300 + $urandom_range(3000);
          end else begin
            detections++;
            // the acquisition queue takes one detection every two cycles over the block
            if (acq_free < cycle) acq_free = cycle;
            pop_from[ctx] = acq_free + ACQ_LATENCY;
            acq_free += ACQ_SPACING;
            // some contexts are released with samples still unread
            if (mode == "random" && $urandom_range(99) < 15) begin
              release_at[ctx] = cycle + 200 + $urandom_range(1500);
            end else begin
              release_at[ctx] = -1;
            end
          end
        end
      end

      // loops model: slot s pops only in cycles s mod 8
      begin
        int slot = cycle % SLOTS_PER_PIPE;
        int ctx = pipe * SLOTS_PER_PIPE + slot;
        bit ready_next;
        ready_next = model_ready(ctx) && !(plan_all_release_valid && released == ctx);
        if (hold_loops_ready[pipe][slot] && ready_next && pop_from[ctx] >= 0 &&
            cycle >= pop_from[ctx] && (read_stop[ctx] < 0 || read_index[ctx] < read_stop[ctx]) &&
            $urandom_range(
                99
            ) < pop_percent) begin
          loops_hold_pop_valid[pipe] = 1'b1;
          loops_hold_pop_slot[pipe] = SLOT_W'(slot);
          last_pop[ctx] = cycle;
        end
      end

      // release a detected context once it has been read to its end
      for (int slot = 0; slot < SLOTS_PER_PIPE; slot++) begin
        int ctx = pipe * SLOTS_PER_PIPE + slot;
        if (phase[ctx] == CTX_CLOSED && decided[ctx] && release_at[ctx] < 0 &&
            read_index[ctx] >= (read_stop[ctx] >= 0 ? read_stop[ctx] : length[ctx] - 1)) begin
          release_at[ctx] = cycle + 20 + $urandom_range(100);
        end
      end
    end
  endtask

  task automatic reset_model();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      phase[ctx] = CTX_IDLE;
      write_next[ctx] = 0;
      read_index[ctx] = 0;
      active[ctx] = 1'b0;
      decided[ctx] = 1'b0;
      load_at[ctx] = -1;
      popped[ctx] = 1'b0;
      pop_from[ctx] = -1;
      last_pop[ctx] = -100;
      idle_until[ctx] = cycle;
      release_at[ctx] = -1;
      read_stop[ctx] = -1;
      stop_after[ctx] = -1;
    end
    acq_free = 0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      expected[pipe].delete();
    end
  endtask

  task automatic step_cycle(int write_percent, int pop_percent);
    @(negedge clk);
    cycle++;
    apply_inputs();
    check_outputs();
    drive_inputs(write_percent, pop_percent);
  endtask

  // RANDOM TRAFFIC
  // Misses, detections at every search length up to the longest, slow and fast readers,
  // releases with samples unread and a reset in mid-traffic.
  task automatic run_random();
    int reset_cycle;
    int pop_percent;
    reset_cycle = total_cycles / 2;
    while (cycle < total_cycles) begin
      if (cycle == reset_cycle) begin
        // reset in mid-traffic, then drive in the first cycle after it ends
        @(negedge clk);
        cycle++;
        rst_n = 1'b0;
        select_hold_valid = '0;
        sob_all_outcome_valid = '0;
        loops_hold_pop_valid = '0;
        plan_all_release_valid = 1'b0;
        @(negedge clk);
        cycle++;
        if (hold_loops_ready !== '0 || hold_loops_valid !== '0) begin
          fail("outputs not cleared by reset");
        end
        rst_n = 1'b1;
        reset_model();
        drive_inputs(40, 100);
      end else begin
        // fast and slow readers in turn, the slow one a little below the writer's rate
        pop_percent = ((cycle / 5000) % 2 == 0) ? 100 : 80;
        step_cycle(40, pop_percent);
      end
    end
    if (pops_checked < 5000 || detections < 50 || misses < 10 || releases_unread < 5) begin
      fail("too little traffic to cover the buffer");
    end
  endtask

  // LONGEST SEARCH
  // All 64 contexts at 16 Msym/s detect together after a max search of 255 steps that won on
  // its first step, and the loops start behind the acquisition queue at the writer's own rate.
  task automatic run_longest();
    int gap;
    int settle;
    gap = ((WINDOW_SAMPLES - 1 + SEARCH_STEPS_MAX - 1 - START_OFFSET) * 125 + 95) / 96 + MF_HISTORY
        + RRC_LEAD + SOB_LEAD;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      start_context(ctx, 3000, 1'b0, gap);
      // one write per 8 cycles in the context's own slot, so the pipes are full
      last_write[ctx] = -SLOTS_PER_PIPE + (ctx % SLOTS_PER_PIPE);
    end
    while (detections < NUM_CTX || releases < NUM_CTX) begin
      step_cycle(100, 100);
      if (cycle > total_cycles) begin
        fail("longest search run did not finish");
        break;
      end
    end
    settle = cycle + 20;
    while (cycle < settle) step_cycle(100, 100);
    $display("writer ahead of m0 by up to %0d samples at the detection", max_first_level);
    if (max_first_level < gap) fail("detections came earlier than the longest search");
    if (hold_loops_ready !== '0) fail("slots still ready after their release");
  endtask

  // STOPPED READERS
  // Apertures that run far past the burst, as with a wide guard: the loops stop popping after
  // their last window while select writes on to the feed end and laps the stopped reader. With
  // resume set, one reader pops again once it has been lapped, which is a deliberately wrong
  // stimulus that reads overwritten samples.
  task automatic run_stopped_readers(bit resume);
    int contexts = 0;
    for (int ctx = 0; ctx < NUM_CTX; ctx += 4) begin
      start_context(ctx, 1400, 1'b0, 60 + $urandom_range(200));
      stop_after[ctx] = 250 + $urandom_range(100);
      contexts++;
    end
    resume_ctx = resume ? 0 : -1;
    while (releases < contexts) begin
      step_cycle(100, 100);
      if (resume_ctx >= 0 && read_stop[resume_ctx] >= 0 &&
          write_next[resume_ctx] > read_stop[resume_ctx] + HOLD_DEPTH + 16) begin
        $display("cycle %0d: context %0d resumes its pops at sample %0d, writer at %0d", cycle,
                 resume_ctx, read_index[resume_ctx], write_next[resume_ctx]);
        read_stop[resume_ctx] = -1;
        resume_ctx = -1;
      end
      if (cycle > total_cycles) begin
        fail("stopped reader run did not finish");
        break;
      end
    end
    repeat (20) step_cycle(100, 100);
    $display("writer ahead of a stopped reader by up to %0d samples", max_lap);
    if (max_lap <= HOLD_DEPTH) fail("no writer lapped a stopped reader");
    if (resume && overwritten_pops == 0) fail("the resumed reader popped no overwritten sample");
    if (!resume && overwritten_pops != 0) fail("a reader popped an overwritten sample");
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = 60000;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    errors = 0;
    cycle = 0;
    max_level = 0;
    max_first_level = 0;
    max_lap = 0;
    overwritten_pops = 0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) epoch[ctx] = 0;
    reset_model();
    select_hold_valid = '0;
    sob_all_outcome_valid = '0;
    loops_hold_pop_valid = '0;
    plan_all_release_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (mode == "random") run_random();
    else if (mode == "longest") run_longest();
    else if (mode == "stopped") run_stopped_readers(1'b0);
    else if (mode == "overrun") run_stopped_readers(1'b1);
    else $fatal(1, "unknown mode %s", mode);

    $display(
        "pops checked %0d, detections %0d, misses %0d, releases %0d (%0d with unread samples), deepest backlog %0d of %0d",
        pops_checked, detections, misses, releases, releases_unread, max_level, HOLD_DEPTH);
    // The resumed reader of the overrun stimulus is behind by more than the buffer on purpose.
    if (max_level > HOLD_DEPTH && mode != "overrun") fail("backlog deeper than the buffer");
    // The overrun stimulus passes only if the checker fired, which its make rule decides.
    if (mode == "overrun" && errors == 0) begin
      $display("OVERRUN STIMULUS DONE: %0d overwritten samples popped", overwritten_pops);
    end else if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
