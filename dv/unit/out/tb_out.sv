// Testbench of the soft-bit buffer: packets, drops, reservations and resets under backpressure.
`timescale 1ns / 1ps
module tb_out;
  import jh_pkg::*;

  parameter int NUM_PAGES = OUT_PAGES;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_in_n = 1'b1;
  logic dp_request = 1'b0;  // the CTRL bit, a register
  logic rst_n;
  logic dp_rst_n;
  logic dp_rst_data_n;
  logic dp_hold;
  always #5 clk = ~clk;

  jh_rst_sync u_sys_sync (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_n)
  );

  jh_rst_sync_request u_dp_sync (
      .clk        (clk),
      .rst_in_n   (rst_in_n),
      .rst_request(dp_request),
      .rst_out_n  (dp_rst_n),
      .rst_data_n (dp_rst_data_n)
  );

  assign dp_hold = dp_request || !dp_rst_data_n;

  // DUT
  logic arm_valid = 0;
  jh_arm_t arm = '0;
  logic [NUM_PIPES-1:0] outcome_valid = '0;
  jh_outcome_t [NUM_PIPES-1:0] outcome = '0;
  logic [NUM_LANES-1:0] llr_valid = '0;
  jh_llr_group_t [NUM_LANES-1:0] llr_group = '0;
  logic reserve_valid;
  jh_reserve_t reserve;
  jh_out_status_t status;
  logic tvalid, tready = 0, tlast, tuser;
  logic [AXIS_W-1:0] tdata;
  logic [AXIS_KEEP_W-1:0] tkeep;

  jh_out #(
      .NUM_PAGES(NUM_PAGES)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dp_rst_n             (dp_rst_n),
      .dp_hold              (dp_hold),
      .plan_all_arm_valid   (arm_valid),
      .plan_all_arm         (arm),
      .sob_all_outcome_valid(outcome_valid),
      .sob_all_outcome      (outcome),
      .demap_out_valid      (llr_valid),
      .demap_out_llr        (llr_group),
      .out_report_valid     (reserve_valid),
      .out_report_reserve   (reserve),
      .out_host_status      (status),
      .m_axis_llr_tvalid    (tvalid),
      .m_axis_llr_tready    (tready),
      .m_axis_llr_tdata     (tdata),
      .m_axis_llr_tkeep     (tkeep),
      .m_axis_llr_tlast     (tlast),
      .m_axis_llr_tuser     (tuser)
  );

  // BURSTS
  typedef enum {
    B_ARMED,
    B_FEEDING,
    B_DONE,
    B_MISSED,
    B_ABORTED
  } bstate_e;

  class burst_c;
    int id;
    int ctx;
    jh_entry_t entry;
    int need;
    int nsym;
    int bits;
    bit detect;
    bstate_e state;
    int arm_cycle;
    int outcome_cycle;
    int ready_cycle;
    int next_sym;
    int last_cycle = -1;
    bit resp_seen;
    bit resp_dropped;
    bit aborted_detected;
    bit received;
    bit dropped_seen;
    int packet_end_cycle = -1;
    int llr[$];
  endclass

  burst_c bursts[$];
  burst_c by_key[int];
  burst_c ctx_owner[NUM_CTX];
  int ctx_free_at[NUM_CTX];
  burst_c arm_history[$];
  int cycle = 0;
  int errors = 0;
  int next_id = 0;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // TEST KNOBS
  int total_bursts = 300;
  int arm_percent = 10;
  int miss_percent = 10;
  int max_length = 700;
  int ready_mode = 0;  // 0 random, 1 long stalls, 2 always ready
  bit stop_arming = 0;
  bit dp_reset_active = 0;
  bit manual = 0;  // directed phase drives the inputs itself
  bit force_arm = 1;  // arm in the first cycle after a reset ends
  int forced_arms = 0;
  int dp_reset_cycle = -1;

  // Bursts armed first, as (bits per symbol, data symbols): every fill a last group can meet,
  // 8PSK symbols straddling words, a last 8PSK group spilling into a second word, and every
  // partial last beat of 16QAM.
  int planned_bits[$] = '{3, 3, 3, 3, 3, 4, 4, 4, 4, 2, 2, 2};
  int planned_symbols[$] = '{64, 65, 69, 70, 75, 64, 65, 66, 67, 64, 65, 71};
  burst_c planned[$];

  function automatic int pages_needed(int length, int bits);
    return ((length - PREAMBLE_LEN) * bits + 1023) / 1024;
  endfunction

  function automatic jh_mod_e modulation_of(int bits);
    return bits == 2 ? MOD_QPSK : (bits == 3 ? MOD_8PSK : MOD_16QAM);
  endfunction

  // STIMULUS
  always @(negedge clk) begin
    cycle++;
    if (manual) begin
      tready = 1;
    end else begin
      arm_valid = 0;
      outcome_valid = '0;
      llr_valid = '0;
      arm = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      llr_group = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};

      if (rst_n && !dp_hold && (!dp_reset_active || force_arm)) begin
        // arm a burst on a free context
        if (!stop_arming && next_id < total_bursts && (force_arm || $urandom_range(
                99
            ) < arm_percent)) begin
          automatic int ctx = $urandom_range(NUM_CTX - 1);
          automatic int owned = 0;
          foreach (ctx_owner[c]) if (ctx_owner[c] != null) owned++;
          if (force_arm) begin
            foreach (ctx_owner[c]) if (ctx_owner[c] == null && cycle >= ctx_free_at[c]) ctx = c;
          end else if (owned >= 48) begin
            ctx = -1;
          end
          if (ctx >= 0)
            if (ctx_owner[ctx] == null && cycle >= ctx_free_at[ctx]) begin
              automatic burst_c b = new();
              b.id = next_id++;
              b.ctx = ctx;
              b.entry.length = LEN_W'($urandom_range(LEN_MIN, max_length));
              if ($urandom_range(9) == 0) b.entry.length = LEN_W'(LEN_MAX);
              b.entry.tick = $urandom;
              b.entry.bin = BIN_IDX_W'($urandom);
              b.entry.rate = jh_rate_e'($urandom_range(3));
              b.bits = $urandom_range(2, 4);
              b.entry.offset = $urandom;
              b.nsym = int'(b.entry.length) - PREAMBLE_LEN;
              if (b.entry.length == LEN_W'(LEN_MAX)) b.nsym = $urandom_range(64, 200);
              b.detect = $urandom_range(99) >= miss_percent;
              if (planned_bits.size() != 0) begin
                b.bits = planned_bits.pop_front();
                b.nsym = planned_symbols.pop_front();
                b.entry.length = LEN_W'(b.nsym + PREAMBLE_LEN);
                b.detect = 1;
                planned.push_back(b);
              end
              b.entry.modulation = modulation_of(b.bits);
              b.need = pages_needed(int'(b.entry.length), b.bits);
              b.state = B_ARMED;
              b.arm_cycle = cycle;
              b.outcome_cycle = cycle + $urandom_range(3, 30);
              for (int i = 0; i < b.bits * b.nsym; i++) b.llr.push_back($urandom_range(62) - 31);
              ctx_owner[ctx] = b;
              by_key[b.id]   = b;
              bursts.push_back(b);
              arm_history.push_back(b);
              arm_valid = 1;
              if (force_arm) forced_arms++;
              force_arm = 0;
              arm.ctx   = CTX_W'(ctx);
              arm.frame = FRAME_NUM_W'(b.id >> PLAN_IDX_W);
              arm.index = PLAN_IDX_W'(b.id);
              arm.entry = b.entry;
            end
        end

        // outcomes, one per pipe
        foreach (ctx_owner[c]) begin
          automatic burst_c b = ctx_owner[c];
          if (b != null && b.state == B_ARMED && cycle >= b.outcome_cycle && b.resp_seen
            && !outcome_valid[c>>3]) begin
            outcome_valid[c>>3] = 1;
            outcome[c>>3].ctx = CTX_W'(c);
            outcome[c>>3].detected = b.detect;
            b.outcome_cycle = cycle;
            if (b.detect) begin
              b.state = B_FEEDING;
              b.ready_cycle = cycle + $urandom_range(1, 8);
            end else begin
              b.state = B_MISSED;
              ctx_owner[c] = null;
              ctx_free_at[c] = cycle + 4;
            end
          end
        end

        // LLR groups, one per lane
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          automatic int start = $urandom_range(15);
          for (int k = 0; k < 16 && !llr_valid[lane]; k++) begin
            automatic int c = lane * 16 + (start + k) % 16;
            automatic burst_c b = ctx_owner[c];
            if (b != null && b.state == B_FEEDING && cycle >= b.ready_cycle) begin
              llr_valid[lane] = 1;
              llr_group[lane].ctx = CTX_W'(c);
              llr_group[lane].first = b.next_sym == 0;
              llr_group[lane].last = b.next_sym == b.nsym - 1;
              llr_group[lane].count = 3'(b.bits);
              for (int k = 0; k < b.bits; k++)
              llr_group[lane].llr[k] = LLR_W'(b.llr[b.bits*b.next_sym+k]);
              b.next_sym++;
              b.ready_cycle = cycle + $urandom_range(0, 2);
              if (b.next_sym == b.nsym) begin
                b.state = B_DONE;
                b.last_cycle = cycle;
                ctx_owner[c] = null;
                ctx_free_at[c] = cycle + $urandom_range(150, 300);
              end
            end
          end
        end
      end

      case (ready_mode)
        0: tready = $urandom_range(99) < 70;
        1: tready = ((cycle / 3000) % 2 == 1) && ($urandom_range(99) < 80);
        default: tready = 1;
      endcase
    end
  end

  // RESERVATION RESPONSES
  // Bounds on the pages held: a reservation must succeed when it fits
  // even if every earlier burst still held its whole reservation, and must
  // fail when the bursts surely still holding theirs leave no room.
  int resp_checked = 0, resp_dropped_count = 0, resp_forced_ok = 0, resp_forced_fail = 0;

  function automatic bit holds_upper(burst_c b, int now);
    if (!b.resp_seen) return 1;
    if (b.resp_dropped) return 0;
    if (b.state == B_MISSED) return now <= b.outcome_cycle + 16;
    if (b.state == B_ABORTED)
      return !b.aborted_detected ? now <= dp_reset_cycle + 200
                                      : (b.packet_end_cycle < 0 || now <= b.packet_end_cycle + 40);
    if (b.state == B_DONE) return b.packet_end_cycle < 0 || now <= b.packet_end_cycle + 40;
    return 1;
  endfunction

  function automatic bit holds_lower(burst_c b);
    return b.resp_seen && !b.resp_dropped && (b.state == B_ARMED || b.state == B_FEEDING);
  endfunction

  always @(posedge clk) begin
    if (rst_n && reserve_valid) begin
      automatic burst_c b;
      automatic int upper = 0, lower = 0;
      if (arm_history.size() == 0) fail("reservation answer without an arm");
      else begin
        b = arm_history.pop_front();
        if (cycle != b.arm_cycle + OUT_RESERVE_LATENCY)
          fail($sformatf("reservation for burst %0d after %0d cycles", b.id, cycle - b.arm_cycle));
        if (int'(reserve.ctx) != b.ctx) fail("reservation answer for the wrong context");
        foreach (bursts[i]) begin
          if (bursts[i] != b) begin
            if (holds_upper(bursts[i], cycle)) upper += bursts[i].need;
            if (holds_lower(bursts[i])) lower += bursts[i].need;
          end
        end
        b.resp_seen = 1;
        b.resp_dropped = reserve.dropped;
        resp_checked++;
        if (reserve.dropped) resp_dropped_count++;
        if (b.need <= NUM_PAGES - upper) begin
          resp_forced_ok++;
          if (reserve.dropped)
            fail($sformatf(
                 "burst %0d dropped needing %0d pages with at most %0d held", b.id, b.need, upper));
        end
        if (b.need > NUM_PAGES - lower) begin
          resp_forced_fail++;
          if (!reserve.dropped)
            fail($sformatf(
                 "burst %0d reserved %0d pages with at least %0d held", b.id, b.need, lower));
        end
      end
    end
  end

  // PACKETS
  int packets = 0, dropped_packets = 0, data_beats = 0;
  burst_c rx_burst;
  int rx_beat = 0;
  int rx_count = 0;
  int last_completion = -1;

  always @(posedge clk) begin
    // The first edge in reset is what clears the flops, so checking starts after it.
    if (!rst_n && tvalid && cycle > 0) fail("stream valid in reset");
    if (rst_n && tvalid && tready) begin
      if (tuser) begin
        automatic jh_descriptor_t d;
        automatic int key;
        d   = tdata;
        key = (int'(d.frame) << PLAN_IDX_W) | int'(d.index);
        if (rx_burst != null) fail("descriptor inside a packet");
        if (!by_key.exists(key)) fail($sformatf("packet for unknown burst %0d", key));
        else begin
          automatic burst_c b = by_key[key];
          rx_burst = b;
          rx_beat  = 0;
          rx_count = int'(d.llr_count);
          packets++;
          if (b.received) fail($sformatf("second packet for burst %0d", b.id));
          b.received = 1;
          b.dropped_seen = d.dropped;
          if (!b.detect) fail($sformatf("packet for missed burst %0d", b.id));
          if (int'(d.ctx) != b.ctx || d.bin != b.entry.bin || d.rate != b.entry.rate
              || d.modulation != b.entry.modulation || d.length != b.entry.length
              || d.tick != b.entry.tick || d.reserved != '0)
            fail($sformatf("descriptor fields of burst %0d", b.id));
          if (d.dropped) begin
            dropped_packets++;
            if (d.llr_count != '0) fail("dropped packet with LLRs");
            if (!b.resp_dropped && b.state != B_ABORTED
                && !(dp_reset_cycle >= 0 && b.last_cycle >= dp_reset_cycle - 80))
              fail($sformatf("burst %0d dropped though its reservation held", b.id));
          end else begin
            if (b.resp_dropped)
              fail($sformatf("burst %0d sent though its reservation failed", b.id));
            if (b.state == B_ABORTED && b.last_cycle < 0)
              fail($sformatf("burst %0d cut by the datapath reset sent as complete", b.id));
            if (rx_count != b.bits * b.nsym)
              fail($sformatf(
                   "burst %0d ctx %0d armed %0d last %0d dp %0d state %0d announces %0d LLRs, expected %0d",
                   b.id,
                   b.ctx,
                   b.arm_cycle,
                   b.last_cycle,
                   dp_reset_cycle,
                   b.state,
                   rx_count,
                   b.bits * b.nsym
                   ));
            // completion order, with slack for the lane queues
            if (b.last_cycle + 200 < last_completion)
              fail($sformatf("burst %0d left well after a later burst", b.id));
            if (b.last_cycle > last_completion) last_completion = b.last_cycle;
          end
          if (tlast != (rx_count == 0)) fail("descriptor tlast");
          if (tkeep != '1) fail("descriptor tkeep");
          if (tlast) begin
            b.packet_end_cycle = cycle;
            rx_burst = null;
          end
        end
      end else begin
        if (rx_burst == null) fail("LLR beat outside a packet");
        else begin
          automatic int base = rx_beat * 16;
          automatic int in_beat = rx_count - base > 16 ? 16 : rx_count - base;
          automatic bit want_last = rx_count - base <= 16;
          data_beats++;
          if (tlast != want_last)
            fail($sformatf("tlast on beat %0d of burst %0d", rx_beat, rx_burst.id));
          for (int i = 0; i < 16; i++) begin
            if (tkeep[i] != (i < in_beat)) fail("tkeep");
            if (i < in_beat) begin
              automatic int got = int'(signed'(tdata[8*i+:8]));
              if (got != rx_burst.llr[base+i])
                fail($sformatf(
                     "burst %0d LLR %0d is %0d, expected %0d",
                     rx_burst.id,
                     base + i,
                     got,
                     rx_burst.llr[base+i]
                     ));
            end
          end
          rx_beat++;
          if (tlast) begin
            rx_burst.packet_end_cycle = cycle;
            rx_burst = null;
          end
        end
      end
    end
  end

  // DATAPATH RESET
  // The request changes just after a rising edge, like the register it stands for, so the
  // stimulus sees the hold bit in the same cycle as the writer does.
  task automatic datapath_reset();
    dp_reset_active = 1;
    @(posedge clk);
    dp_request <= 1'b1;
    @(negedge clk);
    dp_reset_cycle = cycle;
    foreach (ctx_owner[c]) begin
      automatic burst_c b = ctx_owner[c];
      if (b != null) begin
        b.aborted_detected = b.state == B_FEEDING;
        b.state = B_ABORTED;
        ctx_owner[c] = null;
        ctx_free_at[c] = cycle + 100;
      end
    end
    // arm and reservation answers in flight still complete
    repeat (20) @(negedge clk);
    @(posedge clk);
    dp_request <= 1'b0;
    @(negedge clk);
    while (!dp_rst_n) @(negedge clk);
    force_arm = 1;
    repeat (100) @(negedge clk);
    dp_reset_active = 0;
  endtask

  task automatic drain(int limit);
    automatic int start = cycle;
    stop_arming = 1;
    ready_mode  = 2;
    while (cycle - start < limit) begin
      bit busy = 0;
      foreach (ctx_owner[c]) if (ctx_owner[c] != null) busy = 1;
      if (!busy && !tvalid && status.free_pages == 16'(NUM_PAGES)) break;
      @(negedge clk);
    end
    repeat (50) @(negedge clk);
  endtask

  task automatic check_all_received();
    foreach (bursts[i]) begin
      burst_c b = bursts[i];
      bit want = b.detect && b.state != B_MISSED && (b.state != B_ABORTED || b.aborted_detected);
      if (b.state == B_ARMED) want = 0;
      if (want && !b.received) fail($sformatf("burst %0d never left", b.id));
      if (!want && b.received) fail($sformatf("burst %0d left without being detected", b.id));
    end
    if (status.free_pages != 16'(NUM_PAGES))
      fail($sformatf("%0d pages free after the drain, expected %0d", status.free_pages, NUM_PAGES));
    if (status.packets_sent != 32'(packets)) fail("packet counter");
    if (status.bursts_dropped != 32'(dropped_packets)) fail("dropped counter");
  endtask

  // DIRECTED RELEASE TIMING
  // A miss in cycle t returns its pages to an arm in cycle t + 2, which is
  // the cycle the release and the reservation meet, and not to one in t + 1.
  function automatic burst_c new_burst(int ctx, int length, bit detect, int bits = 2);
    burst_c b = new();
    b.id = next_id++;
    b.ctx = ctx;
    b.entry = '0;
    b.entry.length = LEN_W'(length);
    b.entry.modulation = modulation_of(bits);
    b.bits = bits;
    b.entry.tick = $urandom;
    b.need = pages_needed(length, bits);
    b.nsym = length - PREAMBLE_LEN;
    b.detect = detect;
    b.state = B_ARMED;
    b.arm_cycle = cycle;
    by_key[b.id] = b;
    bursts.push_back(b);
    arm_history.push_back(b);
    return b;
  endfunction

  task automatic drive_arm(burst_c b);
    arm_valid = 1;
    arm = '0;
    arm.ctx = CTX_W'(b.ctx);
    arm.frame = FRAME_NUM_W'(b.id >> PLAN_IDX_W);
    arm.index = PLAN_IDX_W'(b.id);
    arm.entry = b.entry;
  endtask

  task automatic drive_miss(burst_c b);
    outcome_valid[b.ctx>>3] = 1;
    outcome[b.ctx>>3].ctx = CTX_W'(b.ctx);
    outcome[b.ctx>>3].detected = 0;
    b.state = B_MISSED;
    b.outcome_cycle = cycle;
  endtask

  // Inputs change just after the falling edge, once the cycle count has moved.
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic directed_release();
    burst_c held[$];
    burst_c late, early, extra;
    manual = 1;
    step();
    for (int c = 0; c < NUM_PAGES; c++) begin
      burst_c b = new_burst(c, 128, 0);
      b.arm_cycle = cycle;
      drive_arm(b);
      held.push_back(b);
      step();
      arm_valid = 0;
    end
    repeat (4) step();
    foreach (held[i]) if (held[i].resp_dropped) fail("directed reservation failed with room");
    if (status.free_pages != 0) fail("directed phase did not fill the buffer");

    // miss in cycle t, arms in t + 1 and t + 2
    drive_miss(held[0]);
    step();
    outcome_valid = '0;
    early = new_burst(NUM_PAGES, 128, 0);
    early.arm_cycle = cycle;
    drive_arm(early);
    step();
    late = new_burst(NUM_PAGES + 1, 128, 0);
    late.arm_cycle = cycle;
    drive_arm(late);
    step();
    arm_valid = 0;
    repeat (4) step();
    if (!early.resp_dropped) fail("an arm one cycle after a miss took the released pages");
    if (late.resp_dropped) fail("an arm two cycles after a miss did not see the released pages");

    // one more must fail, then everything is returned
    extra = new_burst(NUM_PAGES + 2, 128, 0);
    extra.arm_cycle = cycle;
    drive_arm(extra);
    step();
    arm_valid = 0;
    repeat (4) step();
    if (!extra.resp_dropped) fail("reservation beyond the buffer succeeded");
    held.push_back(late);
    held.push_back(early);
    held.push_back(extra);
    for (int i = 1; i < held.size(); i++) begin
      drive_miss(held[i]);
      step();
      outcome_valid = '0;
    end
    repeat (20) step();
    if (status.free_pages != 16'(NUM_PAGES)) fail("pages not all returned after the misses");
    manual = 0;
  endtask

  // DIRECTED RESERVATION SIZES
  // Each burst is armed alone on an empty buffer and must take the pages of (length - 64) x m
  // LLRs, then gives them back with a miss. The lengths sit on both sides of a page edge.
  task automatic directed_reservation();
    int lengths[9] = '{576, 577, 405, 406, 320, 321, 4096, 4096, 4096};
    int bits[9] = '{2, 2, 3, 3, 4, 4, 2, 3, 4};
    int pages[9] = '{1, 2, 1, 2, 1, 2, 8, 12, 16};
    manual = 1;
    step();
    foreach (lengths[i]) begin
      burst_c b = new_burst(i, lengths[i], 0, bits[i]);
      if (b.need != pages[i]) $fatal(1, "page table of the directed reservations");
      b.arm_cycle = cycle;
      drive_arm(b);
      step();
      arm_valid = 0;
      repeat (4) step();
      if (b.resp_dropped) fail($sformatf("directed reservation %0d dropped", i));
      if (int'(status.free_pages) != NUM_PAGES - pages[i])
        fail($sformatf(
             "%0d LLRs a symbol over %0d symbols reserved %0d pages, expected %0d",
             bits[i],
             lengths[i],
             NUM_PAGES - int'(status.free_pages),
             pages[i]
             ));
      drive_miss(b);
      step();
      outcome_valid = '0;
      repeat (20) step();
      if (status.free_pages != 16'(NUM_PAGES)) fail("directed reservation not returned");
    end
    manual = 0;
  endtask

  // DIRECTED DROP
  // On the small buffer, with 10 pages left, a 4,096-symbol 8PSK burst needing 12 is dropped
  // whole: it takes no page, a QPSK burst of 8 pages still fits behind it, and once fed in full
  // it leaves as a descriptor alone.
  task automatic feed(burst_c b);
    int lane = b.ctx / 16;
    outcome_valid[b.ctx>>3] = 1;
    outcome[b.ctx>>3].ctx = CTX_W'(b.ctx);
    outcome[b.ctx>>3].detected = 1;
    b.state = B_FEEDING;
    step();
    outcome_valid = '0;
    for (int n = 0; n < b.nsym; n++) begin
      llr_valid[lane] = 1;
      llr_group[lane] = '0;
      llr_group[lane].ctx = CTX_W'(b.ctx);
      llr_group[lane].first = n == 0;
      llr_group[lane].last = n == b.nsym - 1;
      llr_group[lane].count = 3'(b.bits);
      for (int k = 0; k < b.bits; k++) begin
        b.llr.push_back($urandom_range(62) - 31);
        llr_group[lane].llr[k] = LLR_W'(b.llr[b.bits*n+k]);
      end
      step();
    end
    llr_valid = '0;
    b.state = B_DONE;
    b.last_cycle = cycle;
  endtask

  task automatic directed_drop();
    burst_c held[$];
    burst_c cut, fits;
    manual = 1;
    step();
    held.push_back(new_burst(20, 4096, 0, 4));
    held.push_back(new_burst(21, 2000, 0, 3));
    cut  = new_burst(22, 4096, 1, 3);
    fits = new_burst(23, 4096, 1, 2);
    foreach (held[i]) begin
      held[i].arm_cycle = cycle;
      drive_arm(held[i]);
      step();
    end
    cut.arm_cycle = cycle;
    drive_arm(cut);
    step();
    fits.arm_cycle = cycle;
    drive_arm(fits);
    step();
    arm_valid = 0;
    repeat (4) step();
    if (!cut.resp_dropped) fail("a burst needing 12 pages reserved with 10 free");
    if (fits.resp_dropped) fail("a burst of 8 pages dropped behind a dropped one");
    if (status.free_pages != 16'd2)
      fail($sformatf("%0d pages free, expected 2", status.free_pages));
    feed(cut);
    feed(fits);
    for (int k = 0; k < 5000 && fits.packet_end_cycle < 0; k++) step();
    repeat (20) step();
    if (!cut.received || !fits.received) fail("directed drop: a packet did not leave");
    if (status.free_pages != 16'd10) fail("pages of the sent burst not returned");
    foreach (held[i]) begin
      drive_miss(held[i]);
      step();
      outcome_valid = '0;
    end
    repeat (20) step();
    if (status.free_pages != 16'(NUM_PAGES)) fail("pages not all returned after the drop");
    manual = 0;
  endtask

  // PAGE OWNERSHIP
  // Every page the writer takes must be free, and every page the reader frees must be held.
  bit page_held[NUM_PAGES];
  int pages_taken = 0;

  always @(posedge clk) begin
    if (rst_n && cycle > 0) begin
      if (dut.page_free) begin
        if (!page_held[dut.page_free_num])
          fail($sformatf("page %0d freed while not held", dut.page_free_num));
        page_held[dut.page_free_num] = 0;
      end
      if (dut.writer_store_write.take) begin
        if (page_held[dut.store_writer_pool_page])
          fail($sformatf("page %0d given twice", dut.store_writer_pool_page));
        page_held[dut.store_writer_pool_page] = 1;
        pages_taken++;
      end
    end
  end

  function automatic int pages_still_held();
    int held = 0;
    foreach (page_held[p]) held += page_held[p];
    return held;
  endfunction

  // DIRECTED HOLD
  // The datapath reset is requested in the cycle the writer is offered a burst's last word,
  // which also opens the burst's second page, while three longer bursts are written on the
  // other lanes. The lanes still offer words in that cycle, as they would under a clear that
  // arrives late, and the writer must ignore them: all four bursts leave as dropped
  // descriptors and every page comes back.
  task automatic directed_hold();
    burst_c cut[NUM_LANES];
    int lengths[NUM_LANES] = '{577, 1344, 1344, 2000};
    int bits[NUM_LANES] = '{2, 4, 4, 3};
    int sent[NUM_LANES];
    bit held_now = 0;
    int others_writing = 0;
    manual = 1;
    step();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cut[lane] = new_burst(lane * 16 + 5, lengths[lane], 1, bits[lane]);
      cut[lane].arm_cycle = cycle;
      drive_arm(cut[lane]);
      for (int i = 0; i < bits[lane] * cut[lane].nsym; i++)
        cut[lane].llr.push_back($urandom_range(62) - 31);
      sent[lane] = 0;
      step();
    end
    arm_valid = 0;
    repeat (4) step();
    foreach (cut[lane]) if (cut[lane].resp_dropped) fail("directed hold: reservation failed");
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      outcome_valid[cut[lane].ctx>>3] = 1;
      outcome[cut[lane].ctx>>3].ctx = CTX_W'(cut[lane].ctx);
      outcome[cut[lane].ctx>>3].detected = 1;
      cut[lane].state = B_FEEDING;
    end
    step();
    outcome_valid = '0;

    // feed every lane until the first burst's last word reaches the writer
    for (int k = 0; k < 5000 && !held_now; k++) begin
      if (dut.lanes_writer_valid && dut.lanes_writer_beat.last
          && int'(dut.lanes_writer_beat.ctx) == cut[0].ctx) begin
        dp_request = 1'b1;
        held_now = 1;
        dp_reset_cycle = cycle;
        if (!dut.u_writer.w1_need_page) fail("directed hold: the last word opens no page");
      end
      if (dut.lanes_writer_valid && int'(dut.lanes_writer_beat.ctx) != cut[0].ctx)
        others_writing++;
      llr_valid = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        burst_c b = cut[lane];
        if (sent[lane] < b.nsym) begin
          llr_valid[lane] = 1;
          llr_group[lane] = '0;
          llr_group[lane].ctx = CTX_W'(b.ctx);
          llr_group[lane].first = sent[lane] == 0;
          llr_group[lane].last = sent[lane] == b.nsym - 1;
          llr_group[lane].count = 3'(b.bits);
          for (int i = 0; i < b.bits; i++)
            llr_group[lane].llr[i] = LLR_W'(b.llr[b.bits*sent[lane]+i]);
          sent[lane]++;
        end
      end
      step();
    end
    llr_valid = '0;
    if (!held_now) fail("directed hold: the last word never reached the writer");
    if (others_writing < 100) fail("directed hold: the other lanes were not writing");
    foreach (cut[lane]) begin
      if (sent[lane] >= cut[lane].nsym && lane != 0) fail("directed hold: a long burst ended");
      cut[lane].state = B_ABORTED;
      cut[lane].aborted_detected = 1;
      cut[lane].last_cycle = -1;
    end

    // release, then wait for the four descriptors
    repeat (20) step();
    dp_request = 1'b0;
    while (!dp_rst_n) step();
    for (int k = 0; k < 5000; k++) begin
      bit all_in = 1;
      foreach (cut[lane]) if (cut[lane].packet_end_cycle < 0) all_in = 0;
      if (all_in) break;
      step();
    end
    repeat (50) step();
    foreach (cut[lane]) begin
      if (!cut[lane].received) fail($sformatf("directed hold: burst on lane %0d never left", lane));
      else if (!cut[lane].dropped_seen)
        fail($sformatf("directed hold: burst on lane %0d left whole", lane));
    end
    if (status.free_pages != 16'(NUM_PAGES))
      fail($sformatf("directed hold: %0d pages free, expected %0d", status.free_pages, NUM_PAGES));
    if (pages_still_held() != 0)
      fail($sformatf("directed hold: %0d pages still held after the drain", pages_still_held()));
    manual = 0;
  endtask

  // SEQUENCE
  initial begin
    int phase_bursts;
    foreach (ctx_free_at[c]) ctx_free_at[c] = 0;
    // A falling edge at the start sets every reset flop before the first clock.
    #1 rst_in_n = 0;
    if ($test$plusargs("small")) begin
      total_bursts = 1200;
      arm_percent  = 20;
      ready_mode   = 1;
    end
    repeat (3) @(negedge clk);
    if (tvalid) fail("stream valid in reset");
    rst_in_n = 1;
    while (!rst_n) @(negedge clk);
    if (status.free_pages != 16'(NUM_PAGES)) fail("free pages after reset");

    // traffic under backpressure
    phase_bursts = total_bursts / 2;
    while (next_id < phase_bursts) @(negedge clk);

    // datapath reset in mid-traffic, with a packet on the wire
    ready_mode = 0;
    while (!(tvalid && !tuser)) @(negedge clk);
    datapath_reset();
    if (ready_mode == 0 && $test$plusargs("small")) ready_mode = 1;

    while (next_id < total_bursts) @(negedge clk);
    drain(200000);
    check_all_received();
    foreach (planned[i]) begin
      if (!planned[i].received || planned[i].resp_dropped || planned[i].state != B_DONE)
        fail($sformatf("planned burst %0d did not leave whole", i));
    end
    if (planned.size() != 12 || planned_bits.size() != 0) fail("planned bursts not all armed");
    directed_reservation();
    directed_hold();
    if (pages_still_held() != 0) fail("pages still held after the directed phases");
    if ($test$plusargs("small")) begin
      directed_drop();
      directed_release();
    end

    $display(
        "%0d bursts, %0d packets, %0d dropped, %0d LLR beats; %0d reservations, %0d failed, %0d bound to succeed, %0d bound to fail",
        bursts.size(), packets, dropped_packets, data_beats, resp_checked, resp_dropped_count,
        resp_forced_ok, resp_forced_fail);
    if (packets < total_bursts / 2) fail("too few packets");
    if (forced_arms != 2)
      fail($sformatf("%0d arms in the first cycle after a reset, expected 2", forced_arms));
    if (data_beats < 1000) fail("too few LLR beats");
    if ($test$plusargs("small") && (resp_dropped_count < 20 || resp_forced_fail < 5))
      fail("reservation failures not exercised");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #50000000;
    $fatal(1, "watchdog");
  end

endmodule
