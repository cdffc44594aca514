// Testbench of the matched filters and loop engines with a hold-buffer model.
module tb_loops;
  import jh_pkg::*;

  localparam int MAX_BURSTS = 32;
  localparam int RESET_AFTER = 4000;  // cycles into the second round
  localparam int QUIET = 200;  // cycles checked for silence after the reset
  localparam int MAX_SAMPLES = 11000;  // wideband samples of one burst
  localparam int MAX_SYMBOLS = 4096;
  localparam int BACKLOG = 40;  // wideband samples waiting when a context starts
  localparam int WIDE_PERIOD = 8;  // cycles per wideband sample at 16 Msym/s, doubling per rate below
  localparam int SETTLE = 150;  // symbols before SER and MER are counted
  localparam real MER_MIN_HIGH = 18.5;  // dB, bursts at Es/N0 20 dB
  localparam real MER_MIN_LOW = 9.0;  // dB, bursts at Es/N0 10 dB
  localparam real SER_MAX_LOW = 0.01;
  localparam real MER_MIN_PULL = 22.0;  // dB, Es/N0 30 dB after large initial errors
  localparam real MER_MIN_OFFSET = 19.5;  // dB, pooled, Es/N0 20 dB at up to 10 percent offset
  localparam real MER_MIN_FLOOR = 45.0;  // dB, noiseless bursts, the symbol floor
  localparam real MER_MIN_AFTER_STRONG = 23.0;  // dB, 16QAM at Es/N0 25 dB
  localparam real SETTLE_ENERGY_TOL = 0.3;  // dB, pooled symbol energy against the settle point
  localparam int WATCHDOG = 60000;  // cycles, and 25 per wideband sample of the longest feed
  // feeds that end early, by burst and wideband samples missing from the end
  localparam int NUM_SHORT = 2;
  localparam int SHORT_BURST[NUM_SHORT] = '{3, 14};
  localparam int SHORT_MISSING[NUM_SHORT] = '{60, 31};
  localparam int FIRST_DATA_SAMPLE = 13;  // engine issue at which data symbol 0 is taken
  localparam int FIRST_OUTPUT = 2 * PREAMBLE_LEN - HOLD_HISTORY;
  localparam longint SAMPLE_UNITS = 98304;  // filter positions, per wideband sample
  localparam longint STEP_UNITS = 128000;
  localparam longint TAU_UNITS = 1000;
  localparam int WINDOW_LEAD = 16;
  // loop settings, the reset value of LOOP_MISC and the placeholder row of every modulation and
  // length class
  localparam int GAIN_ROWS = LOOP_GAIN_MODS * LOOP_CLASSES;
  localparam logic [31:0] LOOP_GAINS_ROW = 32'h1107_0904;
  localparam logic [31:0] LOOP_MISC_RESET = 32'h0006_0106;
  localparam real UNIT_RAIL = 512.0;  // SYM_ONE
  localparam int MAX_ROUNDS = 16;
  localparam real STAGE_ERROR = 30.0;  // degrees of phase error from acquisition, +stage_edges
  localparam real STAGE_ERROR_TOL = 6.0;
  localparam real STAGE_STEP_MIN = 12.0;  // degrees, first correction of the gained stage

  logic clk = 1'b0;
  logic rst_n;
  always #1.5 clk = ~clk;

  logic acq_all_valid;
  jh_acq_result_t acq_all_result;
  logic [NUM_PIPES-1:0][SLOTS_PER_PIPE-1:0] hold_loops_ready;
  logic [NUM_PIPES-1:0] hold_loops_valid;
  jh_wide_sample_t [NUM_PIPES-1:0] hold_loops_sample;
  logic [NUM_PIPES-1:0] loops_hold_pop_valid;
  logic [NUM_PIPES-1:0][SLOT_W-1:0] loops_hold_pop_slot;
  logic plan_all_arm_valid;
  jh_arm_t plan_all_arm;
  logic plan_all_release_valid;
  logic [CTX_W-1:0] plan_all_release_ctx;
  jh_cfg_loops_t host_loops_cfg;
  logic [NUM_PIPES-1:0] loops_demap_valid;
  jh_symbol_t [NUM_PIPES-1:0] loops_demap_symbol;
  logic [NUM_PIPES-1:0] loops_report_valid;
  jh_loop_end_t [NUM_PIPES-1:0] loops_report_end;

  jh_loops u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .acq_all_valid         (acq_all_valid),
      .acq_all_result        (acq_all_result),
      .hold_loops_ready      (hold_loops_ready),
      .hold_loops_valid      (hold_loops_valid),
      .hold_loops_sample     (hold_loops_sample),
      .loops_hold_pop_valid  (loops_hold_pop_valid),
      .loops_hold_pop_slot   (loops_hold_pop_slot),
      .plan_all_arm_valid    (plan_all_arm_valid),
      .plan_all_arm          (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .host_loops_cfg        (host_loops_cfg),
      .loops_demap_valid     (loops_demap_valid),
      .loops_demap_symbol    (loops_demap_symbol),
      .loops_report_valid    (loops_report_valid),
      .loops_report_end      (loops_report_end)
  );

  // BURSTS
  // acq_fields: ctx, start, tau, phase, freq, mantissa, exponent, report, tolerance, class,
  // first wideband index, feed length, open tick mod 16, burst length, modulation, rate, and two
  // data symbols on which the carrier phase steps (the length for none)
  localparam int FIELDS = 18;
  int num_bursts;
  int per_round;
  int burst_length[MAX_BURSTS];
  int burst_mod[MAX_BURSTS];
  int burst_rate[MAX_BURSTS];
  int wide_period[MAX_BURSTS];
  int burst_ctx[MAX_BURSTS];
  int acq_fields[MAX_BURSTS][FIELDS];
  logic [17:0] sample_re[MAX_BURSTS][MAX_SAMPLES];
  logic [17:0] sample_im[MAX_BURSTS][MAX_SAMPLES];
  logic [3:0] data_bits[MAX_BURSTS][MAX_SYMBOLS];  // labels, b0 in bit 0
  int burst_of_ctx[NUM_CTX];

  task automatic read_bursts(string path);
    int fd;
    int n;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    n = $fscanf(fd, "%h %h", num_bursts, per_round);
    if (n != 2 || num_bursts > MAX_BURSTS) $fatal(1, "bad header");
    for (int b = 0; b < num_bursts; b++) begin
      for (int f = 0; f < FIELDS; f++) begin
        n = $fscanf(fd, "%h", acq_fields[b][f]);
        if (n != 1) $fatal(1, "short burst header %0d", b);
      end
      burst_ctx[b] = acq_fields[b][0];
      burst_length[b] = acq_fields[b][13];
      burst_mod[b] = acq_fields[b][14];
      burst_rate[b] = acq_fields[b][15];
      wide_period[b] = WIDE_PERIOD << (3 - burst_rate[b]);
      if (burst_length[b] > MAX_SYMBOLS || burst_mod[b] > 2 || burst_rate[b] > 3)
        $fatal(1, "burst %0d: bad length, modulation or rate", b);
      if (acq_fields[b][11] > MAX_SAMPLES) $fatal(1, "burst %0d: feed too long", b);
      for (int i = 0; i < acq_fields[b][11]; i++) begin
        n = $fscanf(fd, "%h %h", sample_re[b][i], sample_im[b][i]);
        if (n != 2) $fatal(1, "short samples %0d", b);
      end
      for (int i = 0; i < burst_length[b] - PREAMBLE_LEN; i++) begin
        n = $fscanf(fd, "%h", value);
        if (n != 1) $fatal(1, "short data %0d", b);
        data_bits[b][i] = 4'(value);
      end
    end
    $fclose(fd);
  endtask

  // HOLD BUFFER MODEL
  // Wideband samples arrive at the burst's rate after a backlog, one per 8 cycles at 16 Msym/s.
  longint cycle = 0;
  longint start_cycle[MAX_BURSTS];
  int popped[MAX_BURSTS];
  int available[MAX_BURSTS];
  int feed[MAX_BURSTS];  // samples the hold model gives, the last one flagged
  bit started[MAX_BURSTS];
  int max_growth = 0;  // backlog above its start, which a filter stall at 16 Msym/s leaves
  int stop_pops[MAX_BURSTS];  // pops up to the one that ends the final window
  int errors = 0;
  bit quiet = 1'b0;  // nothing may leave the loops
  bit common_start;  // every context of a round starts its feed in the same cycle
  logic [NUM_PIPES-1:0] pend_valid[2];
  jh_wide_sample_t [NUM_PIPES-1:0] pend_sample[2];
  jh_wide_sample_t [NUM_PIPES-1:0] pend_next;
  logic [NUM_PIPES-1:0] out_valid;
  jh_wide_sample_t [NUM_PIPES-1:0] out_sample;

  always_comb begin
    hold_loops_ready = '0;
    for (int b = 0; b < num_bursts; b++) begin
      if (started[b] && available[b] > popped[b]) begin
        hold_loops_ready[burst_ctx[b]/8][burst_ctx[b]%8] = 1'b1;
      end
    end
  end

  // The model runs at the falling edge, where every output of the loops is settled.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (quiet && loops_hold_pop_valid[p]) begin
          $error("pop on pipe %0d after the reset", p);
          errors++;
        end
        if (loops_hold_pop_valid[p] && !quiet) begin
          automatic int b = burst_of_ctx[p*8+loops_hold_pop_slot[p]];
          if (!hold_loops_ready[p][loops_hold_pop_slot[p]] || popped[b] >= feed[b]) begin
            $error("pop of slot %0d of pipe %0d without ready", loops_hold_pop_slot[p], p);
            errors++;
          end
          pend_next[p].ctx = CTX_W'(burst_ctx[b]);
          pend_next[p].index = SAMPLE_IDX_W'(acq_fields[b][10] + popped[b]);
          pend_next[p].last = popped[b] == feed[b] - 1;
          pend_next[p].data.re = sample_re[b][popped[b]];
          pend_next[p].data.im = sample_im[b][popped[b]];
          if (popped[b] == stop_pops[b] - 1) begin
            final_arrival[b] = start_cycle[b] + longint'((popped[b] - BACKLOG) * wide_period[b]);
            if (final_arrival[b] < start_cycle[b]) final_arrival[b] = start_cycle[b];
          end
          popped[b]++;
        end
      end
      // data of the pop two cycles back
      out_valid = pend_valid[1];
      out_sample = pend_sample[1];
      pend_valid[1] = pend_valid[0];
      pend_sample[1] = pend_sample[0];
      pend_valid[0] = loops_hold_pop_valid;
      pend_sample[0] = pend_next;

      // arrivals and backlog
      for (int b = 0; b < num_bursts; b++) begin
        if (started[b] && cycle >= start_cycle[b]) begin
          automatic int arrived = BACKLOG + int'((cycle - start_cycle[b]) / wide_period[b]);
          available[b] = (arrived > feed[b]) ? feed[b] : arrived;
          if (burst_rate[b] == 3 && popped[b] > 0 && popped[b] < stop_pops[b] &&
              available[b] - popped[b] - BACKLOG > max_growth)
            max_growth = available[b] - popped[b] - BACKLOG;
        end
      end
    end
  end

  // Filter outputs a feed gives: those whose window ends at or before the final sample, and a
  // zero entry flagged last when the final sample ends no window. Positions are computed here
  // from the acquisition fields, independently of the design.
  int entries[MAX_BURSTS];
  bit marker[MAX_BURSTS];

  // Select's RRC grid against the wideband samples, in filter position units, with the rounding
  // of the loops below 16 Msym/s
  function automatic longint grid_offset(int b);
    if (burst_rate[b] == 3) return longint'(48 * acq_fields[b][12] + 24) * (SAMPLE_UNITS / 768);
    return longint'((48 * acq_fields[b][12] + 792) >> (3 - burst_rate[b])) * (SAMPLE_UNITS / 768);
  endfunction

  function automatic void count_entries(int b);
    longint tau = longint'(sext(acq_fields[b][2], TAU_W));
    longint final_index = longint'(acq_fields[b][10] + feed[b] - 1);
    int total = 2 * burst_length[b] - (2 * PREAMBLE_LEN - 12);
    entries[b] = 0;
    marker[b] = 1'b1;
    for (int k = 0; k < total; k++) begin
      automatic longint position = longint'(acq_fields[b][1] + FIRST_OUTPUT + k) * STEP_UNITS +
          tau * TAU_UNITS + grid_offset(b);
      automatic longint newest = position / SAMPLE_UNITS + WINDOW_LEAD;
      if (newest <= final_index) entries[b] = k + 1;
      if (newest == final_index || k == total - 1 && newest < final_index) marker[b] = 1'b0;
    end
    if (entries[b] == total) marker[b] = 1'b0;
    stop_pops[b] = feed[b];
    if (entries[b] == total) begin
      automatic longint position = longint'(acq_fields[b][1] + FIRST_OUTPUT + total - 1) *
          STEP_UNITS + tau * TAU_UNITS + grid_offset(b);
      stop_pops[b] = int'(position / SAMPLE_UNITS + WINDOW_LEAD) - acq_fields[b][10] + 1;
    end
  endfunction

  assign hold_loops_valid  = out_valid;
  assign hold_loops_sample = out_sample;

  // OUTPUT CHECKS
  int trace_fd;
  bit quality;  // MER and low Es/N0 SER limits
  bit floor_limit;  // MER of noiseless bursts
  bit reset_rows;  // LOOP_GAINS rows left at their reset values
  int symbols[MAX_BURSTS];
  int lasts[MAX_BURSTS];
  int reports[MAX_BURSTS];
  int symbol_errors[MAX_BURSTS];
  int padded[MAX_BURSTS];
  real signal_power[MAX_BURSTS];
  real error_power[MAX_BURSTS];
  real class_signal[2] = '{0.0, 0.0};  // classes 3 and 4, pooled
  real mod_signal[3] = '{0.0, 0.0, 0.0};  // class 5 by modulation, pooled
  real mod_error[3] = '{0.0, 0.0, 0.0};
  real class_error[2] = '{0.0, 0.0};
  real symbol_energy[MAX_BURSTS];  // settled symbols, in SYM_ONE squared
  int energy_count[MAX_BURSTS];

  function automatic int sext(int value, int width);
    int v = value & ((1 << width) - 1);
    return (v >= (1 << (width - 1))) ? v - (1 << width) : v;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (quiet && (loops_demap_valid[p] || loops_report_valid[p])) begin
          $error("output on pipe %0d after the reset", p);
          errors++;
        end
        if (loops_demap_valid[p] && !quiet) begin
          automatic jh_symbol_t sym = loops_demap_symbol[p];
          automatic int b = burst_of_ctx[sym.ctx];
          automatic int n = symbols[b];
          automatic real ideal_re;
          automatic real ideal_im;
          automatic real got_re = real'(sext(int'(sym.data.re), SYM_W));
          automatic real got_im = real'(sext(int'(sym.data.im), SYM_W));
          automatic logic [3:0] decided;
          if (sym.ctx[5:3] != 3'(p)) begin
            $error("symbol of ctx %0d on pipe %0d", sym.ctx, p);
            errors++;
          end
          if (sym.first != (n == 0) || sym.last != (n == burst_length[b] - PREAMBLE_LEN - 1)) begin
            $error("ctx %0d symbol %0d: first %0d last %0d", sym.ctx, n, sym.first, sym.last);
            errors++;
          end
          if (n >= burst_length[b] - PREAMBLE_LEN) begin
            $error("ctx %0d: symbol past the burst", sym.ctx);
            errors++;
          end else if (FIRST_DATA_SAMPLE + 2 * n == entries[b] && marker[b]) begin
            // taken on the zero entry that ends a short feed, neither data nor padding
          end else if (FIRST_DATA_SAMPLE + 2 * n >= entries[b]) begin
            // taken after the feed ended, so it must be zero
            if (sym.data.re != '0 || sym.data.im != '0) begin
              $error("ctx %0d symbol %0d after the feed is %0d %0d, not zero", sym.ctx, n,
                     int'(got_re), int'(got_im));
              errors++;
            end
            padded[b]++;
          end else begin
            ideal_re = ideal_rail(burst_mod[b], data_bits[b][n], 1'b0);
            ideal_im = ideal_rail(burst_mod[b], data_bits[b][n], 1'b1);
            decided  = decide(burst_mod[b], got_re, got_im);
            got_phase[b][n] = $atan2(got_im * ideal_re - got_re * ideal_im,
                                     got_re * ideal_re + got_im * ideal_im) * 180.0 / 3.14159265358979;
            if (n >= SETTLE) begin
              if (decided != data_bits[b][n]) symbol_errors[b]++;
              signal_power[b] += ideal_re * ideal_re + ideal_im * ideal_im;
              error_power[b] += (got_re - ideal_re) ** 2 + (got_im - ideal_im) ** 2;
              symbol_energy[b] += (got_re * got_re + got_im * got_im) / (UNIT_RAIL * UNIT_RAIL);
              energy_count[b]++;
            end
          end
          $fdisplay(trace_fd, "%0d %0d %0d %0d %0d", sym.ctx, n, int'(got_re), int'(got_im),
                    data_bits[b][n]);
          if (sym.last) lasts[b]++;
          symbols[b]++;
        end
        if (loops_report_valid[p] && !quiet) begin
          automatic int b = burst_of_ctx[loops_report_end[p].ctx];
          automatic int diff = int'(loops_report_end[p].freq_error) - acq_fields[b][7];
          reports[b]++;
          if (lasts[b] != 1) begin
            $error("ctx %0d: report before its last symbol", burst_ctx[b]);
            errors++;
          end
          $display("ctx %0d frequency report %0d, true %0d", burst_ctx[b],
                   int'(loops_report_end[p].freq_error), acq_fields[b][7]);
          if (diff > acq_fields[b][8] || diff < -acq_fields[b][8]) begin
            $error("ctx %0d: frequency error off by %0d", burst_ctx[b], diff);
            errors++;
          end
        end
      end
    end
  end

  // CONSTELLATIONS
  // Rails of a label's point at SYM_ONE, and the nearest point's label, as the specification's
  // Modulations section gives them
  function automatic real ideal_rail(int modulation, logic [3:0] label, bit quadrature);
    automatic real major = UNIT_RAIL * $cos(3.14159265358979 / 8.0);
    automatic real minor = UNIT_RAIL * $sin(3.14159265358979 / 8.0);
    automatic real inner = UNIT_RAIL / $sqrt(10.0);
    automatic real size;
    case (modulation)
      1: size = (label[2] ^ quadrature) ? minor : major;
      2: size = label[quadrature ? 3 : 2] ? 3.0 * inner : inner;
      default: size = UNIT_RAIL / $sqrt(2.0);
    endcase
    return label[quadrature] ? -size : size;
  endfunction

  function automatic logic [3:0] decide(int modulation, real re, real im);
    automatic real boundary = 2.0 * UNIT_RAIL / $sqrt(10.0);
    automatic real mag_re = (re < 0.0) ? -re : re;
    automatic real mag_im = (im < 0.0) ? -im : im;
    automatic logic [3:0] label = {2'b00, im < 0.0, re < 0.0};
    if (modulation == 1) label[2] = mag_im > mag_re;
    if (modulation == 2) begin
      label[2] = mag_re > boundary;
      label[3] = mag_im > boundary;
    end
    return label;
  endfunction

  // LOOP REGISTERS
  // LOOP_GAINS rows and LOOP_MISC as the host writes them, unpacked by the specification's fields
  logic [31:0] current_rows[GAIN_ROWS];

  task automatic set_loop_registers(logic [31:0] rows[GAIN_ROWS], logic [31:0] misc_word);
    for (int r = 0; r < GAIN_ROWS; r++) begin
      current_rows[r] = rows[r];
      host_loops_cfg.gains[r/LOOP_CLASSES][r%LOOP_CLASSES].carrier_kp = rows[r][4:0];
      host_loops_cfg.gains[r/LOOP_CLASSES][r%LOOP_CLASSES].carrier_ki = rows[r][12:8];
      host_loops_cfg.gains[r/LOOP_CLASSES][r%LOOP_CLASSES].timing_kp  = rows[r][20:16];
      host_loops_cfg.gains[r/LOOP_CLASSES][r%LOOP_CLASSES].timing_ki  = rows[r][28:24];
    end
    host_loops_cfg.quad_shift = misc_word[4:0];
    host_loops_cfg.quad_enable = misc_word[8];
    host_loops_cfg.gain_shift = misc_word[20:16];
  endtask

  task automatic set_all_rows(logic [31:0] row, logic [31:0] misc_word);
    logic [31:0] rows[GAIN_ROWS];
    for (int r = 0; r < GAIN_ROWS; r++) rows[r] = row;
    set_loop_registers(rows, misc_word);
  endtask

  // STAGE RULE
  // Data symbol n is in stage 0 below floor(3 Nd / 16), in stage 2 from floor(3 Nd / 4), and in
  // stage 1 between, Nd being the data symbols of the burst. Stage s adds s to the proportional
  // and timing integral shifts and 2 s to the carrier integral shift, up to 31.
  logic [31:0] armed_row[MAX_BURSTS];  // gains row of each burst as it was armed

  function automatic int switch_symbol(int b, int stage);
    automatic int data_symbols = burst_length[b] - PREAMBLE_LEN;
    return (stage == 1) ? (3 * data_symbols) / 16 : (3 * data_symbols) / 4;
  endfunction

  function automatic int stage_of_symbol(int b, int n);
    if (n >= switch_symbol(b, 2)) return 2;
    if (n >= switch_symbol(b, 1)) return 1;
    return 0;
  endfunction

  // field 0 carrier kp, 1 carrier ki, 2 timing kp, 3 timing ki
  function automatic int stage_shift(int b, int stage, int field);
    automatic int base = int'((armed_row[b] >> (8 * field)) & 32'h1F);
    automatic int shift = base + ((field == 1) ? 2 * stage : stage);
    return (shift > 31) ? 31 : shift;
  endfunction

  function automatic int row_of(int b);
    automatic int cls = 7;
    while (cls < 12 && burst_length[b] >= (2 << cls)) cls++;
    return burst_mod[b] * LOOP_CLASSES + cls - 7;
  endfunction

  // GAIN STAGE EDGES
  // With +stage_edges each round takes one line of stages.txt, the gains row of every
  // modulation and class and LOOP_MISC. Only the carrier proportional gain is on, so the phase
  // error from acquisition first moves on symbol 1, and the part of a carrier phase step on
  // symbol m that the update of m takes out, (phi(m) - phi(m + 1)) / sin(phi(m)), is
  // 1.11 / 2^kp for the shift kp of m's stage. The steps lie on both sides of both stage edges.
  bit stage_edges;
  int stage_rounds;
  logic [31:0] stage_row[MAX_ROUNDS];
  logic [31:0] stage_misc_word[MAX_ROUNDS];
  real got_phase[MAX_BURSTS][MAX_SYMBOLS];  // degrees against the transmitted symbol
  localparam real PROP_SLOPE = 1.1107;  // pi sqrt(2) / 4, phase taken out per unit sine at shift 0
  localparam real STAGE_STEP_BAND = 1.4142;  // halfway to the neighbouring stages, by ratio

  task automatic read_stages(string path);
    int fd;
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    stage_rounds = 0;
    while (!$feof(fd) && stage_rounds < MAX_ROUNDS) begin
      n = $fscanf(fd, "%h %h", stage_row[stage_rounds], stage_misc_word[stage_rounds]);
      if (n == 2) stage_rounds++;
      else if (n > 0) $fatal(1, "bad line %0d in %s", stage_rounds, path);
    end
    $fclose(fd);
  endtask

  function automatic real wrap_degrees(real value);
    if (value > 180.0) return value - 360.0;
    if (value < -180.0) return value + 360.0;
    return value;
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic check_stage_edge(int b, int real_symbols);
    automatic int round = b / per_round;
    automatic int moved = -1;
    automatic real step = 0.0;
    automatic real still = 0.0;  // largest step before the move
    for (int n = 1; n < real_symbols && moved < 0; n++) begin
      step = wrap_degrees(got_phase[b][n] - got_phase[b][n-1]);
      if (step > STAGE_STEP_MIN || step < -STAGE_STEP_MIN) moved = n;
      else if (magnitude(step) > still) still = magnitude(step);
    end
    $display("ctx %0d round %0d: phase error %0.1f at symbol 0, first moved by %0.1f on symbol %0d",
             burst_ctx[b], round, got_phase[b][0], (moved > 0) ? step : 0.0, moved);
    if (magnitude(got_phase[b][0]) < STAGE_ERROR - STAGE_ERROR_TOL ||
        magnitude(got_phase[b][0]) > STAGE_ERROR + STAGE_ERROR_TOL) begin
      $error("ctx %0d round %0d: phase error %0.1f degrees at symbol 0", burst_ctx[b], round,
             got_phase[b][0]);
      errors++;
    end
    if (moved != 1) begin
      $error("ctx %0d round %0d: phase error first moved on symbol %0d, expected 1", burst_ctx[b],
             round, moved);
      errors++;
    end
    for (int j = 0; j < 2; j++) begin
      automatic int m = acq_fields[b][16+j];
      automatic int stage;
      automatic real expected;
      automatic real taken;
      if (m + 1 >= real_symbols) begin
        $error("ctx %0d round %0d: phase step %0d on symbol %0d past the symbols", burst_ctx[b],
               round, j, m);
        errors++;
        continue;
      end
      stage = stage_of_symbol(b, m);
      expected = PROP_SLOPE / real'(1 << stage_shift(b, stage, 0));
      taken = wrap_degrees(got_phase[b][m] - got_phase[b][m+1]) /
          ($sin(got_phase[b][m] * 3.14159265358979 / 180.0) * 180.0 / 3.14159265358979);
      $display("ctx %0d round %0d: step on symbol %0d (stage %0d), phase %0.2f then %0.2f, taken %0.3f, stage %0d gives %0.3f",
               burst_ctx[b], round, m, stage, got_phase[b][m], got_phase[b][m+1], taken, stage,
               expected);
      if (magnitude(got_phase[b][m]) < STAGE_ERROR - STAGE_ERROR_TOL ||
          taken > expected * STAGE_STEP_BAND || taken < expected / STAGE_STEP_BAND) begin
        $error("ctx %0d round %0d: symbol %0d took %0.3f of a %0.1f degree step, stage %0d gives %0.3f",
               burst_ctx[b], round, m, taken, got_phase[b][m], stage, expected);
        errors++;
      end
    end
  endtask

  // TIMING LOOP PROBE
  // White-box reads of each engine's timing loop, kept here alone so that a change of the
  // engine's hierarchy changes only this block. The shifts are held one cycle because the
  // engine's stage 7 registers may take the next sample before its terms are read.
  logic [NUM_PIPES-1:0] probe_term_valid;  // loop terms of one sample
  logic [NUM_PIPES-1:0][SLOT_W-1:0] probe_term_slot;
  logic [NUM_PIPES-1:0][LEN_W:0] probe_term_index;  // sample number, data symbol n at 13 + 2n
  logic [NUM_PIPES-1:0] probe_term_update;
  longint probe_term_error[NUM_PIPES];  // Gardner error the terms are formed from
  logic [NUM_PIPES-1:0][4:0] probe_term_kp;
  logic [NUM_PIPES-1:0][4:0] probe_term_ki;
  longint probe_term_prop[NUM_PIPES];
  longint probe_term_integ[NUM_PIPES];
  longint probe_term_tau[NUM_PIPES];  // state before the update
  longint probe_term_drift[NUM_PIPES];
  logic [NUM_PIPES-1:0] probe_sample_valid;  // state snapshot of one sample
  logic [NUM_PIPES-1:0][SLOT_W-1:0] probe_sample_slot;
  longint probe_sample_tau[NUM_PIPES];
  longint probe_sample_drift[NUM_PIPES];

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_timing_probe
    logic [4:0] kp_held;
    logic [4:0] ki_held;

    always @(posedge clk) begin
      if (u_dut.g_pipe[p].u_engine.valid_q[7]) begin
        kp_held <= u_dut.g_pipe[p].u_engine.u_update.timing_kp_s7;
        ki_held <= u_dut.g_pipe[p].u_engine.u_update.timing_ki_s7;
      end
    end

    always_comb begin
      probe_term_valid[p] = u_dut.g_pipe[p].u_engine.valid_q[8];
      probe_term_slot[p] = u_dut.g_pipe[p].u_engine.tag_q[8].slot;
      probe_term_index[p] = u_dut.g_pipe[p].u_engine.tag_q[8].index;
      probe_term_update[p] = u_dut.g_pipe[p].u_engine.tag_q[8].update &&
          !u_dut.g_pipe[p].u_engine.tag_q[8].pad;
      probe_term_error[p] = longint'(u_dut.g_pipe[p].u_engine.u_update.terr_q[probe_term_slot[p]]);
      probe_term_kp[p] = kp_held;
      probe_term_ki[p] = ki_held;
      probe_term_prop[p] = longint'(u_dut.g_pipe[p].u_engine.u_update.terr_prop_s8);
      probe_term_integ[p] = longint'(u_dut.g_pipe[p].u_engine.u_update.terr_integ_s8);
      probe_term_tau[p] = longint'(u_dut.g_pipe[p].u_engine.u_update.tau_d[8]);
      probe_term_drift[p] = longint'(u_dut.g_pipe[p].u_engine.u_update.drift_d[8]);
      probe_sample_valid[p] = u_dut.g_pipe[p].u_engine.valid_q[0];
      probe_sample_slot[p] = u_dut.g_pipe[p].u_engine.tag_q[0].slot;
      probe_sample_tau[p] = longint'(u_dut.g_pipe[p].u_engine.u_update.tau_s0);
      probe_sample_drift[p] = longint'(u_dut.g_pipe[p].u_engine.u_update.drift_s0);
    end
  end

  // TIMING PATH TRACE
  // With +timing_trace every engine sample's arrival, interpolated sample and timing state,
  // its Gardner error and gain squared, and its timing loop terms go to timing.txt, for the
  // bit-true model of the timing path (dv/unit/loops/timing_model.py).
  int timing_trace_fd;

  initial begin
    string trace_dir;
    timing_trace_fd = 0;
    if ($test$plusargs("timing_trace")) begin
      if (!$value$plusargs("outdir=%s", trace_dir)) trace_dir = ".";
      timing_trace_fd = $fopen({trace_dir, "/timing.txt"}, "w");
      if (timing_trace_fd == 0) $fatal(1, "cannot open the timing trace");
    end
  end

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_timing_trace
    always @(posedge clk) begin
      if (rst_n && timing_trace_fd != 0) begin
        if (u_dut.g_pipe[p].u_engine.valid_q[1]) begin
          $fdisplay(timing_trace_fd, "A %0d %0d %0d %0d %0d %0d %0d %0d %0d", p,
                    u_dut.g_pipe[p].u_engine.tag_q[1].slot,
                    u_dut.g_pipe[p].u_engine.tag_q[1].index, u_dut.g_pipe[p].u_engine.tag_q[1].pad,
                    int'(u_dut.g_pipe[p].u_engine.arrival.re),
                    int'(u_dut.g_pipe[p].u_engine.arrival.im),
                    longint'(u_dut.g_pipe[p].u_engine.u_update.tau_d[1]),
                    int'(u_dut.g_pipe[p].u_engine.u_update.gm_d[1]),
                    int'(u_dut.g_pipe[p].u_engine.u_update.gexp_d[1]));
        end
        if (u_dut.g_pipe[p].u_engine.valid_q[2]) begin
          $fdisplay(timing_trace_fd, "Y %0d %0d %0d %0d %0d", p,
                    u_dut.g_pipe[p].u_engine.tag_q[2].slot, u_dut.g_pipe[p].u_engine.tag_q[2].index,
                    int'(u_dut.g_pipe[p].u_engine.interp_detect_sample.re),
                    int'(u_dut.g_pipe[p].u_engine.interp_detect_sample.im));
        end
        if (u_dut.g_pipe[p].u_engine.valid_q[7]) begin
          $fdisplay(timing_trace_fd, "G %0d %0d %0d %0d %0d", p,
                    u_dut.g_pipe[p].u_engine.tag_q[7].slot, u_dut.g_pipe[p].u_engine.tag_q[7].index,
                    longint'(u_dut.g_pipe[p].u_engine.detect_update_error_s7.gardner),
                    longint'(u_dut.g_pipe[p].u_engine.u_update.gm2_d[7]));
        end
        if (u_dut.g_pipe[p].u_engine.valid_q[8]) begin
          $fdisplay(
              timing_trace_fd, "U %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", p,
              u_dut.g_pipe[p].u_engine.tag_q[8].slot, u_dut.g_pipe[p].u_engine.tag_q[8].index,
              u_dut.g_pipe[p].u_engine.tag_q[8].update && !u_dut.g_pipe[p].u_engine.tag_q[8].pad,
              longint'(u_dut.g_pipe[p].u_engine.u_update.tau_d[8]),
              longint'(u_dut.g_pipe[p].u_engine.u_update.drift_d[8]),
              longint'(u_dut.g_pipe[p].u_engine.u_update.terr_prop_s8),
              longint'(u_dut.g_pipe[p].u_engine.u_update.terr_integ_s8), probe_term_kp[p],
              probe_term_ki[p]);
        end
        if (u_dut.g_pipe[p].u_engine.valid_q[9]) begin
          $fdisplay(timing_trace_fd, "E %0d %0d %0d %0d", p, u_dut.g_pipe[p].u_engine.tag_q[9].slot,
                    u_dut.g_pipe[p].u_engine.tag_q[9].index,
                    longint'(u_dut.g_pipe[p].u_engine.u_update.gard_err));
        end
      end
    end
  end

  // TIMING STAGE EDGES
  // With +timing_edges every update's timing shifts must be those of its symbol's stage, each
  // term must be the Gardner error shifted by them and rounded to within half a step, and the
  // next sample of the context must read the state the terms give. On both sides of every stage
  // edge the term must also differ from what the other side's shift would give, so that an edge
  // one symbol early or late cannot pass.
  localparam longint TAU_LIMIT = longint'(2) << 24;  // interpolator range, samples
  bit timing_edges;
  int timing_checked[MAX_BURSTS];  // updates whose terms were checked
  int timing_resolved[MAX_BURSTS];  // edge sides on which both terms tell the stages apart
  int timing_followed[MAX_BURSTS];  // updates whose state the next sample was seen to read
  bit timing_pending[NUM_CTX];
  int timing_symbol[NUM_CTX];
  longint timing_tau[NUM_CTX];
  longint timing_drift[NUM_CTX];

  function automatic int timing_shift(int b, int stage, bit integral);
    return stage_shift(b, stage, integral ? 3 : 2);
  endfunction

  // A term is taken as the error shifted right by the given amount when it lies within half a
  // step of the exact quotient.
  function automatic bit term_fits(longint term, longint error, int shift);
    longint scaled = term <<< shift;
    longint half = longint'(1) <<< shift;
    longint diff = 2 * (scaled - error);
    return diff <= half && diff >= -half;
  endfunction

  always @(negedge clk) begin
    if (rst_n && !quiet && timing_edges) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        automatic int ctx = p * SLOTS_PER_PIPE + int'(probe_term_slot[p]);
        automatic int b = burst_of_ctx[ctx];
        if (probe_term_valid[p] && probe_term_update[p] && started[b] && burst_ctx[b] == ctx) begin
          automatic int round = b / per_round;
          automatic int n = (int'(probe_term_index[p]) - FIRST_DATA_SAMPLE) / 2;
          automatic int stage = stage_of_symbol(b, n);
          automatic int kp = timing_shift(b, stage, 1'b0);
          automatic int ki = timing_shift(b, stage, 1'b1);
          automatic longint error = probe_term_error[p];
          automatic int sides = 0;
          if (int'(probe_term_kp[p]) != kp || int'(probe_term_ki[p]) != ki) begin
            $error("ctx %0d symbol %0d: timing shifts %0d and %0d, stage %0d has %0d and %0d",
                   ctx, n, probe_term_kp[p], probe_term_ki[p], stage, kp, ki);
            errors++;
          end
          if (!term_fits(probe_term_prop[p], error, kp) ||
              !term_fits(probe_term_integ[p], error, ki)) begin
            $error("ctx %0d symbol %0d: timing terms %0d and %0d from Gardner error %0d, stage %0d shifts %0d and %0d",
                   ctx, n, probe_term_prop[p], probe_term_integ[p], error, stage, kp, ki);
            errors++;
          end
          // the stage across an edge on either side of this symbol
          for (int side = -1; side <= 1; side += 2) begin
            automatic int other = stage_of_symbol(b, n + side);
            if (n + side >= 0 && n + side < burst_length[b] - PREAMBLE_LEN && other != stage) begin
              if (term_fits(probe_term_prop[p], error, timing_shift(b, other, 1'b0)) ||
                  term_fits(probe_term_integ[p], error, timing_shift(b, other, 1'b1))) begin
                $error("ctx %0d symbol %0d: Gardner error %0d does not tell stage %0d from stage %0d",
                       ctx, n, error, stage, other);
                errors++;
              end else begin
                sides++;
              end
            end
          end
          timing_resolved[b] += sides;
          timing_checked[b]++;
          timing_symbol[ctx] = n;
          timing_tau[ctx] = probe_term_tau[p] + probe_term_drift[p] + probe_term_prop[p];
          timing_drift[ctx] = probe_term_drift[p] + probe_term_integ[p];
          timing_pending[ctx] = 1'b1;
          if (timing_tau[ctx] >= TAU_LIMIT || timing_tau[ctx] < -TAU_LIMIT) begin
            $error("ctx %0d symbol %0d: timing state %0d leaves the interpolator's range", ctx, n,
                   timing_tau[ctx]);
            errors++;
          end
        end
      end
      // the first sample after an update reads its state
      for (int p = 0; p < NUM_PIPES; p++) begin
        automatic int ctx = p * SLOTS_PER_PIPE + int'(probe_sample_slot[p]);
        if (probe_sample_valid[p] && timing_pending[ctx]) begin
          timing_followed[burst_of_ctx[ctx]]++;
          if (probe_sample_tau[p] != timing_tau[ctx] || probe_sample_drift[p] != timing_drift[ctx]) begin
            $error("ctx %0d: sample after symbol %0d reads timing %0d drift %0d, expected %0d and %0d",
                   ctx, timing_symbol[ctx], probe_sample_tau[p], probe_sample_drift[p],
                   timing_tau[ctx], timing_drift[ctx]);
            errors++;
          end
          timing_pending[ctx] = 1'b0;
        end
      end
    end
  end

  // GAINS BY CLASS
  // With +classes stages.txt holds the 18 LOOP_GAINS rows and LOOP_MISC on one line. Each
  // burst is checked against the row it was armed with, and the table is rewritten once every
  // burst is armed.
  bit classes;
  bit modulation_limit;  // +modulations, MER of every modulation at every rate
  bit strong_before;  // +strong_before, 16QAM after a burst 30 dB stronger
  logic [31:0] class_rows[GAIN_ROWS];

  task automatic read_class_rows(string path);
    int fd;
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int r = 0; r < GAIN_ROWS; r++) begin
      n = $fscanf(fd, "%h", class_rows[r]);
      if (n != 1) $fatal(1, "short row %0d in %s", r, path);
    end
    n = $fscanf(fd, "%h", stage_misc_word[0]);
    if (n != 1) $fatal(1, "no LOOP_MISC in %s", path);
    stage_rounds = 1;
    $fclose(fd);
  endtask

  // GAIN SETTLE POINT
  // With +gain_settle the bursts of class 9 are at Es/N0 8 dB with the reset gain settings.
  // settle.txt holds, for each modulation, the mean symbol energy in dB at which the
  // specification's gain detector averages to zero over random symbols and noise. The settled
  // symbols of each modulation, pooled, must lie within SETTLE_ENERGY_TOL of it.
  bit gain_settle;
  real settle_expected[3];

  task automatic read_settle(string path);
    int fd;
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int m = 0; m < 3; m++) begin
      n = $fscanf(fd, "%f", settle_expected[m]);
      if (n != 1) $fatal(1, "no settle point of modulation %0d in %s", m, path);
    end
    $fclose(fd);
  endtask

  // CARRIER TERMS
  // With +carrier_terms or +classes every update's carrier shifts must be those of its symbol's
  // stage under the row the burst was armed with, its proportional and integral terms must be
  // the carrier error shifted by them exactly, and the quadricorrelator must close on the first
  // symbol of stage 1 alone. Where the carrier error is not zero, the terms on both sides of a
  // stage edge must also differ from what the other side's shifts would give.
  bit carrier_terms;
  logic [NUM_PIPES-1:0] probe_carrier_valid;
  logic [NUM_PIPES-1:0][SLOT_W-1:0] probe_carrier_slot;
  logic [NUM_PIPES-1:0][LEN_W:0] probe_carrier_index;
  logic [NUM_PIPES-1:0] probe_carrier_update;
  logic [NUM_PIPES-1:0][1:0] probe_carrier_stage;
  logic [NUM_PIPES-1:0] probe_carrier_close;
  longint probe_carrier_error[NUM_PIPES];
  logic [NUM_PIPES-1:0][4:0] probe_carrier_kp;
  logic [NUM_PIPES-1:0][4:0] probe_carrier_ki;
  longint probe_carrier_prop[NUM_PIPES];
  longint probe_carrier_integ[NUM_PIPES];
  int carrier_checked[MAX_BURSTS];
  int carrier_resolved[MAX_BURSTS];  // edge sides told apart
  int carrier_blind[MAX_BURSTS];  // edge sides with a zero carrier error, which nothing tells apart
  int first_in_stage[MAX_BURSTS][3];  // first data symbol updated in each stage, -1 for none
  int closes[MAX_BURSTS];
  int close_symbol[MAX_BURSTS];

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_carrier_probe
    logic [4:0] kp_held;
    logic [4:0] ki_held;

    always @(posedge clk) begin
      if (u_dut.g_pipe[p].u_engine.valid_q[7]) begin
        kp_held <= u_dut.g_pipe[p].u_engine.u_update.carrier_kp_s7;
        ki_held <= u_dut.g_pipe[p].u_engine.u_update.carrier_ki_s7;
      end
    end

    always_comb begin
      probe_carrier_valid[p] = u_dut.g_pipe[p].u_engine.valid_q[8];
      probe_carrier_slot[p] = u_dut.g_pipe[p].u_engine.tag_q[8].slot;
      probe_carrier_index[p] = u_dut.g_pipe[p].u_engine.tag_q[8].index;
      probe_carrier_update[p] = u_dut.g_pipe[p].u_engine.tag_q[8].update &&
          !u_dut.g_pipe[p].u_engine.tag_q[8].pad;
      probe_carrier_stage[p] = u_dut.g_pipe[p].u_engine.tag_q[8].stage;
      probe_carrier_close[p] = u_dut.g_pipe[p].u_engine.tag_q[8].quad_close;
      probe_carrier_error[p] = longint'(u_dut.g_pipe[p].u_engine.u_detect.costas_s8);
      probe_carrier_kp[p] = kp_held;
      probe_carrier_ki[p] = ki_held;
      probe_carrier_prop[p] = longint'(u_dut.g_pipe[p].u_engine.u_update.prop_s8);
      probe_carrier_integ[p] = longint'(u_dut.g_pipe[p].u_engine.u_update.integ_s8);
    end
  end

  function automatic longint carrier_term(longint error, int shift, int scale);
    return (error <<< scale) >>> shift;
  endfunction

  always @(negedge clk) begin
    if (rst_n && !quiet && carrier_terms) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        automatic int ctx = p * SLOTS_PER_PIPE + int'(probe_carrier_slot[p]);
        automatic int b = burst_of_ctx[ctx];
        if (probe_carrier_valid[p] && probe_carrier_update[p] && started[b] && burst_ctx[b] == ctx) begin
          automatic int n = (int'(probe_carrier_index[p]) - FIRST_DATA_SAMPLE) / 2;
          automatic int stage = stage_of_symbol(b, n);
          automatic int kp = stage_shift(b, stage, 0);
          automatic int ki = stage_shift(b, stage, 1);
          automatic longint error = probe_carrier_error[p];
          if (int'(probe_carrier_stage[p]) != stage) begin
            $error("ctx %0d symbol %0d: stage %0d, the rule gives %0d", ctx, n,
                   probe_carrier_stage[p], stage);
            errors++;
          end
          if (first_in_stage[b][probe_carrier_stage[p]] < 0)
            first_in_stage[b][probe_carrier_stage[p]] = n;
          if (probe_carrier_close[p]) begin
            closes[b]++;
            close_symbol[b] = n;
          end
          if (int'(probe_carrier_kp[p]) != kp || int'(probe_carrier_ki[p]) != ki) begin
            $error("ctx %0d symbol %0d: carrier shifts %0d and %0d, stage %0d has %0d and %0d",
                   ctx, n, probe_carrier_kp[p], probe_carrier_ki[p], stage, kp, ki);
            errors++;
          end
          if (probe_carrier_prop[p] != carrier_term(error, kp, 16) ||
              probe_carrier_integ[p] != carrier_term(error, ki, 15)) begin
            $error("ctx %0d symbol %0d: carrier terms %0d and %0d from error %0d, stage %0d shifts %0d and %0d",
                   ctx, n, probe_carrier_prop[p], probe_carrier_integ[p], error, stage, kp, ki);
            errors++;
          end
          for (int side = -1; side <= 1; side += 2) begin
            automatic int other = stage_of_symbol(b, n + side);
            if (n + side >= 0 && n + side < burst_length[b] - PREAMBLE_LEN && other != stage) begin
              if (error == 0) begin
                carrier_blind[b]++;
              end else if (probe_carrier_prop[p] == carrier_term(error, stage_shift(b, other, 0), 16) ||
                           probe_carrier_integ[p] == carrier_term(error, stage_shift(b, other, 1), 15)) begin
                $error("ctx %0d symbol %0d: carrier error %0d does not tell stage %0d from stage %0d",
                       ctx, n, error, stage, other);
                errors++;
              end else begin
                carrier_resolved[b]++;
              end
            end
          end
          carrier_checked[b]++;
        end
      end
    end
  end

  task automatic check_carrier_terms(int b, int real_symbols);
    automatic int edges = 0;
    for (int n = 1; n < burst_length[b] - PREAMBLE_LEN; n++) begin
      if (stage_of_symbol(b, n) != stage_of_symbol(b, n - 1)) edges++;
    end
    $display("ctx %0d: length %0d modulation %0d row %0d (%08h), stages from symbols 0, %0d, %0d seen, %0d and %0d by the rule, quadricorrelator closed %0d times on symbol %0d, %0d updates checked, %0d of %0d edge sides told apart, %0d with a zero error",
             burst_ctx[b], burst_length[b], burst_mod[b], row_of(b), armed_row[b],
             first_in_stage[b][1], first_in_stage[b][2], switch_symbol(b, 1), switch_symbol(b, 2),
             closes[b], close_symbol[b], carrier_checked[b], carrier_resolved[b], 2 * edges,
             carrier_blind[b]);
    if (carrier_checked[b] != real_symbols || carrier_resolved[b] + carrier_blind[b] != 2 * edges ||
        first_in_stage[b][0] != 0 || first_in_stage[b][1] != switch_symbol(b, 1) ||
        first_in_stage[b][2] != switch_symbol(b, 2)) begin
      $error("ctx %0d: %0d updates checked of %0d, %0d edge sides of %0d, stages from %0d and %0d",
             burst_ctx[b], carrier_checked[b], real_symbols, carrier_resolved[b] + carrier_blind[b],
             2 * edges, first_in_stage[b][1], first_in_stage[b][2]);
      errors++;
    end
    if (closes[b] != 1 || close_symbol[b] != switch_symbol(b, 1)) begin
      $error("ctx %0d: quadricorrelator closed %0d times, last on symbol %0d, expected once on %0d",
             burst_ctx[b], closes[b], close_symbol[b], switch_symbol(b, 1));
      errors++;
    end
  endtask

  task automatic check_timing_edges(int b, int real_symbols);
    automatic int round = b / per_round;
    automatic int edges = 0;
    for (int n = 1; n < burst_length[b] - PREAMBLE_LEN; n++) begin
      if (stage_of_symbol(b, n) != stage_of_symbol(b, n - 1)) edges++;
    end
    $display("ctx %0d round %0d: timing terms checked on %0d symbols, state on %0d, %0d stage edges, %0d sides resolved",
             burst_ctx[b], round, timing_checked[b], timing_followed[b], edges, timing_resolved[b]);
    // the last symbol's update may have no sample after it
    if (timing_checked[b] != real_symbols || timing_followed[b] < real_symbols - 1 ||
        timing_resolved[b] != 2 * edges) begin
      $error("ctx %0d round %0d: %0d updates checked and %0d followed of %0d, %0d edge sides resolved of %0d",
             burst_ctx[b], round, timing_checked[b], timing_followed[b], real_symbols,
             timing_resolved[b], 2 * edges);
      errors++;
    end
  endtask

  // ROUNDS
  task automatic start_round(int round);
    int first = round * per_round;
    longint common_cycle;
    for (int b = first; b < first + per_round; b++) begin
      burst_of_ctx[burst_ctx[b]] = b;
      started[b] = 1'b0;
      popped[b] = 0;
      available[b] = 0;
      symbols[b] = 0;
      lasts[b] = 0;
      reports[b] = 0;
      symbol_errors[b] = 0;
      padded[b] = 0;
      signal_power[b] = 0.0;
      error_power[b] = 0.0;
      symbol_energy[b] = 0.0;
      energy_count[b] = 0;
      timing_checked[b] = 0;
      timing_resolved[b] = 0;
      timing_followed[b] = 0;
      timing_pending[burst_ctx[b]] = 1'b0;
      carrier_checked[b] = 0;
      carrier_resolved[b] = 0;
      carrier_blind[b] = 0;
      first_in_stage[b] = '{-1, -1, -1};
      closes[b] = 0;
      close_symbol[b] = -1;
    end
    for (int b = first; b < first + per_round; b++) begin
      @(posedge clk);
      #0.1;
      plan_all_arm_valid = 1'b1;
      plan_all_arm.ctx = CTX_W'(burst_ctx[b]);
      plan_all_arm.entry.length = LEN_W'(burst_length[b]);
      plan_all_arm.entry.rate = jh_rate_e'(burst_rate[b]);
      plan_all_arm.entry.modulation = jh_mod_e'(burst_mod[b]);
      plan_all_arm.open_tick = TICK_W'(acq_fields[b][12]);
      armed_row[b] = current_rows[row_of(b)];
    end
    @(posedge clk);
    #0.1 plan_all_arm_valid = 1'b0;
    common_cycle = cycle + longint'(3 * per_round + 8);
    for (int b = first; b < first + per_round; b++) begin
      repeat (2) @(posedge clk);
      #0.1;
      acq_all_valid = 1'b1;
      acq_all_result = '0;
      acq_all_result.ctx = CTX_W'(burst_ctx[b]);
      acq_all_result.start_index = SAMPLE_IDX_W'(acq_fields[b][1]);
      acq_all_result.tau = TAU_W'(acq_fields[b][2]);
      acq_all_result.phase = PHASE_W'(acq_fields[b][3]);
      acq_all_result.freq = FREQ_W'(acq_fields[b][4]);
      acq_all_result.gain.mant = UF_MANT_W'(acq_fields[b][5]);
      acq_all_result.gain.exponent = UF_EXP_W'(acq_fields[b][6]);
      @(posedge clk);
      #0.1 acq_all_valid = 1'b0;
      start_cycle[b] = common_start ? common_cycle : cycle + longint'($urandom_range(8));
      started[b] = 1'b1;
    end
  endtask

  // A round runs until every burst has reported, or is cut by a reset after the given cycles.
  task automatic run_round(int round, int reset_after);
    int first = round * per_round;
    int watchdog = WATCHDOG;
    for (int b = first; b < first + per_round; b++) begin
      if (WATCHDOG + 25 * feed[b] * wide_period[b] / WIDE_PERIOD > watchdog)
        watchdog = WATCHDOG + 25 * feed[b] * wide_period[b] / WIDE_PERIOD;
    end
    start_round(round);
    if (classes) begin
      // a table write after arming, which the bursts in flight must not take
      for (int r = 0; r < GAIN_ROWS; r++) class_rows[r] = class_rows[(r+1)%GAIN_ROWS] ^ 32'h0303_0303;
      set_loop_registers(class_rows, stage_misc_word[0]);
    end
    fork
      begin
        automatic bit done = 1'b0;
        automatic int waited = 0;
        while (!done) begin
          @(posedge clk);
          waited++;
          done = 1'b1;
          for (int b = first; b < first + per_round; b++) if (reports[b] == 0) done = 1'b0;
          if (reset_after != 0 && waited >= reset_after) done = 1'b1;
        end
      end
      begin
        repeat (watchdog) @(posedge clk);
        $error("watchdog: round %0d did not finish", round);
        errors++;
      end
    join_any
    disable fork;
    if (reset_after != 0) begin
      @(negedge clk);
      rst_n = 1'b0;
      quiet = 1'b1;
      for (int b = first; b < first + per_round; b++) started[b] = 1'b0;
      pend_valid[0] = '0;
      pend_valid[1] = '0;
      out_valid = '0;
      repeat (5) @(posedge clk);
      #0.1 rst_n = 1'b1;
      repeat (QUIET) @(posedge clk);
      quiet = 1'b0;
    end
  endtask

  // LATENCY
  // From the arrival of the sample that ends the final window to the last symbol
  longint final_arrival[MAX_BURSTS];
  longint worst_latency = 0;

  always @(negedge clk) begin
    if (rst_n && !quiet) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (loops_demap_valid[p] && loops_demap_symbol[p].last) begin
          automatic int b = burst_of_ctx[loops_demap_symbol[p].ctx];
          if (entries[b] == 2 * burst_length[b] - (2 * PREAMBLE_LEN - 12) &&
              cycle - final_arrival[b] > worst_latency)
            worst_latency = cycle - final_arrival[b];
        end
      end
    end
  end

  // FILTER OUTPUT RATE
  // Longest run of consecutive cycles in which one pipe's filter wrote an output
  int run_length[NUM_PIPES];
  int longest_run = 0;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_rate
    always @(negedge clk) begin
      if (!rst_n || !u_dut.g_pipe[p].u_mf.write_valid) begin
        run_length[p] = 0;
      end else begin
        run_length[p]++;
        if (run_length[p] > longest_run) longest_run = run_length[p];
      end
    end
  end

  // DETECTOR ERRORS
  // With +detector_errors the carrier and gain errors of every sample are formed again from its
  // normalized sample by the slicer and detector table of the loops' description. QPSK must
  // match exactly. 8PSK and 16QAM must lie within two steps of 1/4,096 of the table constants'
  // exact products, four once the carrier error is doubled. Both are held to their limits.
  bit detector_errors;
  int detector_checked[3] = '{0, 0, 0};

  function automatic longint held(longint value, longint limit);
    return value > limit ? limit : value < -limit ? -limit : value;
  endfunction

  function automatic longint carrier_held(longint value);
    return value > 16383 ? 32767 : value < -16383 ? -32767 : 2 * value;
  endfunction

  task automatic check_detector(int p, longint u, longint v, int modulation, longint costas,
                                longint gain);
    automatic longint magnitude_u = u < 0 ? -u - 1 : u;  // ones' complement, as the slicer
    automatic longint magnitude_v = v < 0 ? -v - 1 : v;
    automatic longint point_re = 1024, point_im = 1024, target = 5793;
    automatic longint sign_re = u < 0 ? -1 : 1;
    automatic longint sign_im = v < 0 ? -1 : 1;
    automatic real carrier_exact, gain_exact, slack;
    if (modulation == 1) begin
      point_re = magnitude_v > magnitude_u ? 554 : 1338;
      point_im = magnitude_v > magnitude_u ? 1338 : 554;
    end else if (modulation == 2) begin
      automatic bit outer_re = u > 2590 || u < -2590;
      automatic bit outer_im = v > 2590 || v < -2590;
      point_re = outer_re ? 1374 : 458;
      point_im = outer_im ? 1374 : 458;
      target = outer_re && outer_im ? 10427 : outer_re || outer_im ? 5793 : 1159;
    end
    carrier_exact = real'(v * sign_re * point_re - u * sign_im * point_im) / 1024.0;
    gain_exact = real'(target) - real'(u * sign_re * point_re + v * sign_im * point_im) / 1024.0;
    slack = modulation == 0 ? 0.0 : 2.0;
    if (costas < carrier_held(longint'($ceil(carrier_exact - slack))) ||
        costas > carrier_held(longint'($floor(carrier_exact + slack)))) begin
      $error("pipe %0d modulation %0d sample (%0d, %0d): carrier error %0d, exactly %0.3f doubled",
             p, modulation, u, v, costas, carrier_exact);
      errors++;
    end
    if (gain < held(longint'($ceil(gain_exact - slack)), 131071) ||
        gain > held(longint'($floor(gain_exact + slack)), 131071)) begin
      $error("pipe %0d modulation %0d sample (%0d, %0d): gain error %0d, exactly %0.3f", p,
             modulation, u, v, gain, gain_exact);
      errors++;
    end
    detector_checked[modulation]++;
  endtask

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_detector_probe
    logic signed [jh_loops_pkg::ENGINE_S_W-1:0] u_s6;
    logic signed [jh_loops_pkg::ENGINE_S_W-1:0] v_s6;
    logic signed [jh_loops_pkg::ENGINE_S_W-1:0] u_s7;
    logic signed [jh_loops_pkg::ENGINE_S_W-1:0] v_s7;
    jh_mod_e modulation_s6;
    jh_mod_e modulation_s7;

    always @(posedge clk) begin
      if (u_dut.g_pipe[p].u_engine.valid_q[5]) begin
        u_s6 <= u_dut.g_pipe[p].u_engine.u_detect.norm_next.re;
        v_s6 <= u_dut.g_pipe[p].u_engine.u_detect.norm_next.im;
        modulation_s6 <= u_dut.g_pipe[p].u_engine.tag_q[5].modulation;
      end
      if (u_dut.g_pipe[p].u_engine.valid_q[6]) begin
        u_s7 <= u_s6;
        v_s7 <= v_s6;
        modulation_s7 <= modulation_s6;
      end
    end

    always @(negedge clk) begin
      if (rst_n && detector_errors && u_dut.g_pipe[p].u_engine.valid_q[7])
        check_detector(p, longint'(u_s7), longint'(v_s7), int'(modulation_s7),
                       longint'(u_dut.g_pipe[p].u_engine.u_detect.costas_s7),
                       longint'(u_dut.g_pipe[p].u_engine.u_detect.amp_err_s7));
    end
  end

  // SEQUENCE
  // +reset_round cuts the second round with a reset and runs it again, +short ends two feeds
  // early, +common_start starts every feed of a round in one cycle, +offset_limit applies the
  // offset MER limit to classes 3 and 4, +modulations the per-burst and pooled limits to every
  // modulation of class 5, and +strong_before the limits of classes 6 and 7.
  bit reset_round;
  bit short_feeds;
  bit offset_limit;

  task automatic release_round(int round);
    for (int b = round * per_round; b < (round + 1) * per_round; b++) begin
      @(posedge clk);
      #0.1;
      plan_all_release_valid = 1'b1;
      plan_all_release_ctx   = CTX_W'(burst_ctx[b]);
    end
    @(posedge clk);
    #0.1 plan_all_release_valid = 1'b0;
  endtask

  initial begin
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    quality = $test$plusargs("quality");
    floor_limit = $test$plusargs("floor");
    reset_rows = $test$plusargs("reset_rows");
    reset_round = $test$plusargs("reset_round");
    short_feeds = $test$plusargs("short");
    common_start = $test$plusargs("common_start");
    offset_limit = $test$plusargs("offset_limit");
    stage_edges = $test$plusargs("stage_edges");
    timing_edges = $test$plusargs("timing_edges");
    classes = $test$plusargs("classes");
    carrier_terms = $test$plusargs("carrier_terms") || classes;
    modulation_limit = $test$plusargs("modulations");
    strong_before = $test$plusargs("strong_before");
    detector_errors = $test$plusargs("detector_errors");
    gain_settle = $test$plusargs("gain_settle");
    for (int i = 0; i < NUM_CTX; i++) burst_of_ctx[i] = 0;
    read_bursts({outdir, "/bursts.txt"});
    if (gain_settle) read_settle({outdir, "/settle.txt"});
    if (classes) begin
      read_class_rows({outdir, "/stages.txt"});
    end else if (stage_edges || timing_edges || carrier_terms) begin
      read_stages({outdir, "/stages.txt"});
      if (stage_rounds != num_bursts / per_round) $fatal(1, "%0d stage lines for %0d rounds",
                                                         stage_rounds, num_bursts / per_round);
    end
    trace_fd = $fopen({outdir, "/symbols.txt"}, "w");
    for (int b = 0; b < num_bursts; b++) begin
      started[b] = 1'b0;
      popped[b] = 0;
      available[b] = 0;
      symbols[b] = 0;
      lasts[b] = 0;
      reports[b] = 0;
      symbol_errors[b] = 0;
      padded[b] = 0;
      signal_power[b] = 0.0;
      error_power[b] = 0.0;
      symbol_energy[b] = 0.0;
      energy_count[b] = 0;
      timing_checked[b] = 0;
      timing_resolved[b] = 0;
      timing_followed[b] = 0;
      feed[b] = acq_fields[b][11];
    end
    for (int i = 0; i < NUM_CTX; i++) timing_pending[i] = 1'b0;
    if (short_feeds) begin
      for (int i = 0; i < NUM_SHORT; i++) begin
        if (SHORT_BURST[i] >= num_bursts)
          $fatal(1, "short burst %0d not in the file", SHORT_BURST[i]);
        feed[SHORT_BURST[i]] = feed[SHORT_BURST[i]] - SHORT_MISSING[i];
      end
    end
    for (int b = 0; b < num_bursts; b++) begin
      count_entries(b);
      final_arrival[b] = 0;
    end
    pend_valid[0] = '0;
    pend_valid[1] = '0;
    pend_sample[0] = '0;
    pend_sample[1] = '0;
    pend_next = '0;
    out_valid = '0;
    out_sample = '0;
    acq_all_valid = 1'b0;
    acq_all_result = '0;
    plan_all_arm_valid = 1'b0;
    plan_all_arm = '0;
    plan_all_release_valid = 1'b0;
    plan_all_release_ctx = '0;
    host_loops_cfg = '0;
    set_all_rows(LOOP_GAINS_ROW, LOOP_MISC_RESET);
    if (reset_rows) begin
      logic [31:0] reset_words[GAIN_ROWS];
      for (int r = 0; r < GAIN_ROWS; r++) begin
        reset_words[r] = LOOP_GAINS_RESET[r/LOOP_CLASSES][r%LOOP_CLASSES];
      end
      set_loop_registers(reset_words, LOOP_MISC_RESET);
    end
    if (classes) set_loop_registers(class_rows, stage_misc_word[0]);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // rounds on the same contexts, each released before the next
    for (int round = 0; round < num_bursts / per_round; round++) begin
      if (round > 0) release_round(round - 1);
      if ((stage_edges || timing_edges || carrier_terms) && !classes) begin
        set_all_rows(stage_row[round], stage_misc_word[round]);
      end
      if (round == 1 && reset_round) run_round(1, RESET_AFTER);
      run_round(round, 0);
    end
    repeat (50) @(posedge clk);
    release_round(num_bursts / per_round - 1);
    repeat (10) @(posedge clk);

    // SUMMARY
    for (int b = 0; b < num_bursts; b++) begin
      automatic int real_symbols = 0;
      automatic int owed_pads = 0;
      automatic int counted;
      automatic real mer = 10.0 * $log10(signal_power[b] / (error_power[b] + 1.0e-9));
      automatic real ser;
      automatic int cls = acq_fields[b][9];
      automatic bit high = cls != 0 && cls != 9;
      for (int n = 0; n < burst_length[b] - PREAMBLE_LEN; n++) begin
        if (FIRST_DATA_SAMPLE + 2 * n < entries[b]) real_symbols++;
        else if (FIRST_DATA_SAMPLE + 2 * n > entries[b] || !marker[b]) owed_pads++;
      end
      counted = real_symbols - SETTLE;
      if (stage_edges) check_stage_edge(b, real_symbols);
      if (timing_edges) check_timing_edges(b, real_symbols);
      if (carrier_terms) check_carrier_terms(b, real_symbols);
      ser = real'(symbol_errors[b]) / real'(counted);
      $display("ctx %0d: %0d symbols, %0d zero padded, SER %f, MER %0.2f dB", burst_ctx[b],
               symbols[b], padded[b], ser, mer);
      if (feed[b] != acq_fields[b][11])
        $display("ctx %0d: short feed, %0d filter outputs, zero entry %0d", burst_ctx[b],
                 entries[b], marker[b]);
      if (padded[b] != owed_pads) begin
        $error("ctx %0d: %0d padded symbols, expected %0d", burst_ctx[b], padded[b], owed_pads);
        errors++;
      end
      if (symbols[b] != burst_length[b] - PREAMBLE_LEN || lasts[b] != 1 || reports[b] != 1) begin
        $error("ctx %0d: %0d symbols, %0d last, %0d reports", burst_ctx[b], symbols[b], lasts[b],
               reports[b]);
        errors++;
      end
      if (cls == 2 && mer < MER_MIN_PULL) begin
        $error("ctx %0d: MER %0.2f dB after pull-in", burst_ctx[b], mer);
        errors++;
      end
      if (high && symbol_errors[b] != 0) begin
        $error("ctx %0d: %0d symbol errors at Es/N0 20 dB", burst_ctx[b], symbol_errors[b]);
        errors++;
      end
      if (quality && (high ? mer < MER_MIN_HIGH : (mer < MER_MIN_LOW || ser > SER_MAX_LOW))) begin
        $error("ctx %0d: SER %f MER %0.2f dB below the limit", burst_ctx[b], ser, mer);
        errors++;
      end
      if (floor_limit && mer < MER_MIN_FLOOR) begin
        $error("ctx %0d: MER %0.2f dB without noise, below %0.1f dB", burst_ctx[b], mer,
               MER_MIN_FLOOR);
        errors++;
      end
      if (modulation_limit && mer < MER_MIN_HIGH) begin
        $error("ctx %0d: modulation %0d rate %0d MER %0.2f dB at Es/N0 20 dB, below %0.1f dB",
               burst_ctx[b], burst_mod[b], burst_rate[b], mer, MER_MIN_HIGH);
        errors++;
      end
      if (strong_before && cls == 6 && mer < MER_MIN_HIGH) begin
        $error("ctx %0d: MER %0.2f dB at Es/N0 20 dB, below %0.1f dB", burst_ctx[b], mer,
               MER_MIN_HIGH);
        errors++;
      end
      if (strong_before && cls == 7 && mer < MER_MIN_AFTER_STRONG) begin
        $error("ctx %0d: 16QAM MER %0.2f dB at Es/N0 25 dB after a burst 30 dB stronger, below %0.1f dB",
               burst_ctx[b], mer, MER_MIN_AFTER_STRONG);
        errors++;
      end
      if (cls == 5) begin
        mod_signal[burst_mod[b]] += signal_power[b];
        mod_error[burst_mod[b]] += error_power[b];
      end
      if (cls >= 3 && cls <= 4) begin
        class_signal[cls-3] += signal_power[b];
        class_error[cls-3] += error_power[b];
      end
    end
    // The offset limit is judged on the pooled symbols of a class, because the MER of one
    // burst of a few hundred symbols scatters by about 0.2 dB at 20 dB.
    for (int c = 0; c < 2; c++) begin
      automatic real pooled = 10.0 * $log10(class_signal[c] / (class_error[c] + 1.0e-9));
      if (offset_limit) begin
        $display("%s: pooled MER %0.2f dB", c == 0 ? "offsets within 10%" : "offset at 10%",
                 pooled);
        if (class_signal[c] == 0.0 || pooled < MER_MIN_OFFSET) begin
          $error("pooled MER %0.2f dB at Es/N0 20 dB, below %0.1f dB", pooled, MER_MIN_OFFSET);
          errors++;
        end
      end
    end
    // Every modulation at every rate, pooled as the offset limit is
    if (modulation_limit) begin
      for (int m = 0; m < 3; m++) begin
        automatic real pooled = 10.0 * $log10(mod_signal[m] / (mod_error[m] + 1.0e-9));
        $display("modulation %0d at 10%% offset, every rate: pooled MER %0.2f dB", m, pooled);
        if (mod_signal[m] == 0.0 || pooled < MER_MIN_OFFSET) begin
          $error("modulation %0d: pooled MER %0.2f dB at Es/N0 20 dB, below %0.1f dB", m, pooled,
                 MER_MIN_OFFSET);
          errors++;
        end
      end
    end
    if (gain_settle) begin
      for (int m = 0; m < 3; m++) begin
        automatic real energy = 0.0;
        automatic int count = 0;
        automatic real energy_db;
        for (int b = 0; b < num_bursts; b++) begin
          if (acq_fields[b][9] == 9 && burst_mod[b] == m) begin
            energy += symbol_energy[b];
            count += energy_count[b];
          end
        end
        if (count == 0) begin
          $error("modulation %0d: no settled symbols at Es/N0 8 dB", m);
          errors++;
        end else begin
          energy_db = 10.0 * $log10(energy / real'(count));
          $display("modulation %0d at Es/N0 8 dB: settled symbol energy %0.3f dB, settle point %0.3f dB, %0d symbols",
                   m, energy_db, settle_expected[m], count);
          if (energy_db < settle_expected[m] - SETTLE_ENERGY_TOL ||
              energy_db > settle_expected[m] + SETTLE_ENERGY_TOL) begin
            $error("modulation %0d: settled symbol energy %0.3f dB, not within %0.1f dB of %0.3f dB",
                   m, energy_db, SETTLE_ENERGY_TOL, settle_expected[m]);
            errors++;
          end
        end
      end
    end
    if (detector_errors) begin
      $display("detector errors checked: %0d QPSK, %0d 8PSK, %0d 16QAM samples",
               detector_checked[0], detector_checked[1], detector_checked[2]);
      for (int b = 0; b < num_bursts; b++) begin
        if (detector_checked[burst_mod[b]] == 0) begin
          $error("no detector error of modulation %0d checked", burst_mod[b]);
          errors++;
          break;
        end
      end
    end
    $display("backlog growth %0d samples, worst final-window sample to last symbol %0d cycles",
             max_growth, worst_latency);
    $display("longest run of filter outputs on one pipe %0d cycles", longest_run);
    if (common_start && longest_run < SLOTS_PER_PIPE) begin
      $error("the filter never made an output in each of %0d consecutive cycles", SLOTS_PER_PIPE);
      errors++;
    end
    // At 16 Msym/s every stall of a filter leaves the backlog one sample longer for good.
    if (max_growth > 1) begin
      $error("backlog grew by %0d samples", max_growth);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED: %0d bursts", num_bursts);
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
