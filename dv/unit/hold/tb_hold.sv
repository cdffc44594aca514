// Hold buffer testbench against a behavioural model of every context.
module tb_hold;
  import jh_pkg::*;

  localparam int START_OFFSET = 2 * PREAMBLE_LEN - HOLD_HISTORY;

  logic                                               clk = 1'b0;
  logic                                               rst_n;

  logic           [NUM_PIPES-1:0]                     select_all_valid;
  jh_sel_sample_t [NUM_PIPES-1:0]                     select_all_sample;
  logic           [NUM_PIPES-1:0]                     sob_all_outcome_valid;
  jh_outcome_t    [NUM_PIPES-1:0]                     sob_all_outcome;
  logic                                               plan_all_release_valid;
  logic           [    CTX_W-1:0]                     plan_all_release_ctx;
  logic           [NUM_PIPES-1:0]                     loops_hold_pop_valid;
  logic           [NUM_PIPES-1:0][        SLOT_W-1:0] loops_hold_pop_slot;
  logic           [NUM_PIPES-1:0][SLOTS_PER_PIPE-1:0] hold_loops_ready;
  logic           [NUM_PIPES-1:0]                     hold_loops_valid;
  jh_sel_sample_t [NUM_PIPES-1:0]                     hold_loops_sample;

  jh_hold dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .select_all_valid      (select_all_valid),
      .select_all_sample     (select_all_sample),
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
  int decide_at[NUM_CTX];
  bit will_miss[NUM_CTX];
  int last_write[NUM_CTX];
  int last_pop[NUM_CTX];
  int idle_until[NUM_CTX];
  int release_at[NUM_CTX];

  // expected pops, one queue per pipe
  typedef struct {
    int cycle;
    int ctx;
    int index;
    int epoch;
  } expect_t;
  expect_t expected[NUM_PIPES][$];

  int cycle;
  int errors;
  int pops_checked;
  int detections;
  int misses;
  int releases;
  int releases_unread;
  int max_level;
  int total_cycles;

  function automatic jh_sel_cplx_t sample_data(int ctx, int index, int ep);
    jh_sel_cplx_t value;
    int unsigned  hash;
    hash = (ctx * 32'h9e3779b1) ^ (index * 32'h85ebca6b) ^ (ep * 32'hc2b2ae35);
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h2c1b3c6d;
    hash = hash ^ (hash >> 12);
    value.re = hash[15:0];
    value.im = hash[31:16];
    return value;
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
        jh_sel_cplx_t want = sample_data(item.ctx, item.index, item.epoch);
        if (hold_loops_valid[pipe] !== 1'b1) begin
          fail($sformatf("pipe %0d: no sample %0d cycles after the pop", pipe, HOLD_READ_LATENCY));
        end else if (hold_loops_sample[pipe].ctx != CTX_W'(item.ctx) ||
                     hold_loops_sample[pipe].index != SAMPLE_IDX_W'(item.index) ||
                     hold_loops_sample[pipe].data != want ||
                     hold_loops_sample[pipe].exponent != SEL_EXP_W'(item.index % 9) ||
                     hold_loops_sample[pipe].last != (item.index == length[item.ctx] - 1)) begin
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
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (select_all_valid[pipe]) begin
        int ctx = select_all_sample[pipe].ctx;
        write_next[ctx] = select_all_sample[pipe].index + 1;
      end
      if (sob_all_outcome_valid[pipe]) begin
        int ctx = sob_all_outcome[pipe].ctx;
        if (sob_all_outcome[pipe].detected) begin
          active[ctx] = 1'b1;
          read_index[ctx] = sob_all_outcome[pipe].start_index + START_OFFSET;
        end else begin
          active[ctx] = 1'b0;
        end
      end
      if (loops_hold_pop_valid[pipe]) begin
        int ctx = pipe * SLOTS_PER_PIPE + loops_hold_pop_slot[pipe];
        expected[pipe].push_back('{cycle + HOLD_READ_LATENCY - 1, ctx, read_index[ctx], epoch[ctx]
                                 });
        read_index[ctx]++;
      end
    end
    if (plan_all_release_valid) begin
      active[plan_all_release_ctx] = 1'b0;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (active[ctx] && write_next[ctx] - read_index[ctx] > max_level) begin
        max_level = write_next[ctx] - read_index[ctx];
      end
    end
  endtask

  // STIMULUS
  task automatic drive_inputs(int pop_percent);
    int released;
    select_all_valid = '0;
    sob_all_outcome_valid = '0;
    loops_hold_pop_valid = '0;
    plan_all_release_valid = 1'b0;
    released = -1;

    // one release per cycle over the whole block
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (released < 0 && phase[ctx] != CTX_IDLE && release_at[ctx] >= 0 &&
          cycle >= release_at[ctx]) begin
        released = ctx;
      end
    end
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
      int pop_first = $urandom_range(SLOTS_PER_PIPE - 1);

      // start idle contexts
      for (int slot = 0; slot < SLOTS_PER_PIPE; slot++) begin
        int ctx = pipe * SLOTS_PER_PIPE + slot;
        if (phase[ctx] == CTX_IDLE && ctx != released && cycle >= idle_until[ctx] && $urandom_range(
                99
            ) < 2) begin
          phase[ctx] = CTX_FEED;
          epoch[ctx]++;
          length[ctx] = 260 + $urandom_range(400);
          write_next[ctx] = 0;
          decided[ctx] = 1'b0;
          will_miss[ctx] = $urandom_range(99) < 20;
          decide_at[ctx] = 128 + $urandom_range(60);
          last_write[ctx] = -100;
          release_at[ctx] = -1;
        end
      end

      // one sample per pipe, each context at least 11 cycles apart
      for (int step = 0; step < SLOTS_PER_PIPE; step++) begin
        int slot = (first + step) % SLOTS_PER_PIPE;
        int ctx = pipe * SLOTS_PER_PIPE + slot;
        if (!select_all_valid[pipe] && phase[ctx] == CTX_FEED &&
            cycle - last_write[ctx] >= 11 && $urandom_range(
                99
            ) < 60) begin
          select_all_valid[pipe] = 1'b1;
          select_all_sample[pipe].ctx = CTX_W'(ctx);
          select_all_sample[pipe].index = SAMPLE_IDX_W'(write_next[ctx]);
          select_all_sample[pipe].last = write_next[ctx] == length[ctx] - 1;
          select_all_sample[pipe].exponent = SEL_EXP_W'(write_next[ctx] % 9);
          select_all_sample[pipe].data = sample_data(ctx, write_next[ctx], epoch[ctx]);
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
          int start = write_next[ctx] - 2 * PREAMBLE_LEN - $urandom_range(40);
          if (start < 0) start = 0;
          sob_all_outcome_valid[pipe] = 1'b1;
          sob_all_outcome[pipe].ctx = CTX_W'(ctx);
          sob_all_outcome[pipe].detected = !will_miss[ctx];
          sob_all_outcome[pipe].start_index = will_miss[ctx] ? SAMPLE_IDX_W'($urandom) :
              SAMPLE_IDX_W'(start);
          decided[ctx] = 1'b1;
          if (will_miss[ctx]) begin
            misses++;
            release_at[ctx] = cycle + 300 + $urandom_range(3000);
          end else begin
            detections++;
            // some contexts are released with samples still unread
            release_at[ctx] = ($urandom_range(99) < 15) ? cycle + 200 + $urandom_range(1500) : -1;
          end
        end
      end

      // loops model: one pop per pipe, each context at most once per issue window
      for (int step = 0; step < SLOTS_PER_PIPE; step++) begin
        int slot = (pop_first + step) % SLOTS_PER_PIPE;
        int ctx = pipe * SLOTS_PER_PIPE + slot;
        bit ready_next;
        ready_next = model_ready(ctx) && !(plan_all_release_valid && released == ctx);
        if (!loops_hold_pop_valid[pipe] && hold_loops_ready[pipe][slot] && ready_next &&
            cycle - last_pop[ctx] >= LOOP_ISSUE_CYCLES && $urandom_range(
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
            read_index[ctx] >= length[ctx] - 1) begin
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
      last_pop[ctx] = -100;
      idle_until[ctx] = cycle;
      release_at[ctx] = -1;
    end
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      expected[pipe].delete();
    end
  endtask

  initial begin
    int reset_cycle;
    int pop_percent;
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = 60000;
    errors = 0;
    cycle  = 0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) epoch[ctx] = 0;
    reset_model();
    select_all_valid = '0;
    sob_all_outcome_valid = '0;
    loops_hold_pop_valid = '0;
    plan_all_release_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = total_cycles / 2;

    while (cycle < total_cycles) begin
      @(negedge clk);
      cycle++;
      if (cycle == reset_cycle) begin
        // reset in mid-traffic, then drive in the first cycle after it ends
        rst_n = 1'b0;
        select_all_valid = '0;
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
      end else begin
        apply_inputs();
        check_outputs();
      end
      // slow and fast readers in turn
      pop_percent = ((cycle / 5000) % 2 == 0) ? 90 : 35;
      drive_inputs(pop_percent);
    end

    $display(
        "pops checked %0d, detections %0d, misses %0d, releases %0d (%0d with unread samples), deepest backlog %0d",
        pops_checked, detections, misses, releases, releases_unread, max_level);
    if (pops_checked < 5000 || detections < 50 || misses < 10 || releases_unread < 5) begin
      fail("too little traffic to cover the buffer");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
