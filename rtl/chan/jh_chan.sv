// Channelizer: 32-bin polyphase filter bank, 2x oversampled, four bins per cycle.
module jh_chan
  import jh_pkg::*;
  import jh_chan_coeffs_pkg::*;
(
    input logic clk,
    // The bound checker also samples the reset, in its disable conditions.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic           front_chan_valid,
    input jh_front_pair_t front_chan_pair,

    output logic                                chan_select_valid,
    output jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_select_bins
);

  localparam int TAPS_PER_BRANCH = 16;
  localparam int STEPS = BIN_FRAME_CYCLES;
  localparam int STEP_W = $clog2(STEPS);
  localparam int FILL_PAIRS = NUM_BINS * TAPS_PER_BRANCH / TICKS_PER_CYCLE;
  localparam int FILL_W = $clog2(FILL_PAIRS + 1);
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(FILL_PAIRS);
  localparam int PRODUCT_W = FRONT_W + COEF_W;
  localparam int ACC_W = PRODUCT_W + 4;
  localparam int BRANCH_FRAC = 4;  // fraction bits kept below the input LSB
  localparam int BRANCH_W = 20;
  localparam int FFT8_W = BRANCH_W + 3;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEPS - 1);
  localparam int FRAME_SHIFT = $clog2(BIN_FRAME_TICKS);

  typedef struct packed {
    logic valid;
    logic [STEP_W-1:0] step;
    logic parity;  // parity of the frame being read
    logic [BIN_FRAME_W-1:0] frame;
  } read_ctrl_t;

  typedef struct packed {
    logic [STEP_W-1:0] step;
    logic [BIN_FRAME_W-1:0] frame;
  } select_ctrl_t;

  // INPUT REGISTER
  logic in_valid_q;
  jh_front_pair_t in_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= front_chan_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (front_chan_valid) begin
      in_pair_q <= front_chan_pair;
    end
  end

  // BRANCH DELAY LINES
  // Branch r holds the last 16 samples whose tick is r modulo 32, newest at index 0. The lines
  // are shift registers rather than a RAM because every cycle reads 64 of their samples.
  jh_front_cplx_t [NUM_BINS-1:0][TAPS_PER_BRANCH-1:0] line_q;
  logic [NUM_BINS-1:0] line_shift;

  always_comb begin
    for (int r = 0; r < NUM_BINS; r++) begin
      line_shift[r] = in_valid_q && (in_pair_q.tick[BIN_IDX_W-1:1] == $unsigned(4'(r / 2)));
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_BINS; r++) begin
      if (line_shift[r]) begin
        for (int tap = TAPS_PER_BRANCH - 1; tap > 0; tap--) begin
          line_q[r][tap] <= line_q[r][tap-1];
        end
        line_q[r][0] <= (r % 2 == 1) ? in_pair_q.s1 : in_pair_q.s0;
      end
    end
  end

  // FILL AND READ SCHEDULE
  // A frame is read while the first half of the next frame shifts in. Step s reads first the
  // branches the next frame overwrites, so every read sees the window of its own frame.
  logic [FILL_W-1:0] fill_q;
  logic fill_done;
  logic run_q;
  read_ctrl_t read_ctrl;

  assign fill_done = (fill_q == FILL_FULL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (!in_valid_q) begin
      fill_q <= '0;
    end else if (!fill_done) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  always_comb begin
    read_ctrl.step   = in_pair_q.tick[BIN_IDX_W-2:1];
    read_ctrl.parity = !in_pair_q.tick[BIN_IDX_W-1];
    read_ctrl.frame  = in_pair_q.tick[TICK_W-1:FRAME_SHIFT] - 1'b1;
    read_ctrl.valid  = in_valid_q && ((read_ctrl.step == '0) ? fill_done : run_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else if (!in_valid_q) begin
      run_q <= 1'b0;
    end else if (read_ctrl.step == '0) begin
      run_q <= fill_done;
    end
  end

  // TAP AND COEFFICIENT SELECT
  // Lane i of step s takes branch 4c + i, c being the FFT time index. Branches are numbered by
  // tick modulo 32 rather than by place in the window, which is the phase correction of the
  // 2x-oversampled bank: the transform needs no output twiddle, and a tone keeps its phase from
  // frame to frame. The prototype phase of a branch then alternates with the frame parity.
  logic select_valid_q;
  select_ctrl_t select_ctrl_q;
  logic [STEP_W-1:0] select_time_q;
  jh_front_cplx_t [BINS_PER_CYCLE-1:0][TAPS_PER_BRANCH-1:0] select_taps_q;
  // The real and imaginary products of a tap read copies of the coefficient of their own, so
  // that each register bit drives one row of partial products. The attribute keeps synthesis
  // from joining the copies.
  (* keep *) logic signed [BINS_PER_CYCLE-1:0][TAPS_PER_BRANCH-1:0][COEF_W-1:0] select_coefs_re_q;
  (* keep *) logic signed [BINS_PER_CYCLE-1:0][TAPS_PER_BRANCH-1:0][COEF_W-1:0] select_coefs_im_q;
  logic [STEP_W-1:0] read_time;

  assign read_time = {read_ctrl.step[STEP_W-1] ^ !read_ctrl.parity, read_ctrl.step[STEP_W-2:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= read_ctrl.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_ctrl.valid) begin
      select_ctrl_q.step <= read_ctrl.step;
      select_ctrl_q.frame <= read_ctrl.frame;
      select_time_q <= read_time;
    end
  end

  for (genvar lane = 0; lane < BINS_PER_CYCLE; lane++) begin : g_select
    logic [BIN_IDX_W-1:0] branch;
    logic [BIN_IDX_W-1:0] phase;

    assign branch = {read_time, 2'(lane)};
    assign phase  = read_ctrl.parity ? (5'd31 - branch) : (5'd15 - branch);

    always_ff @(posedge clk) begin
      if (read_ctrl.valid) begin
        select_taps_q[lane] <= line_q[branch];
        for (int tap = 0; tap < TAPS_PER_BRANCH; tap++) begin
          select_coefs_re_q[lane][tap] <= $unsigned(PROTO[{4'(tap), phase}]);
          select_coefs_im_q[lane][tap] <= $unsigned(PROTO[{4'(tap), phase}]);
        end
      end
    end
  end

  // BRANCH FILTERS AND 8-POINT TRANSFORMS
  logic [BINS_PER_CYCLE-1:0][STEPS-1:0][1:0][BRANCH_W-1:0] branch_sums;
  logic [BINS_PER_CYCLE-1:0] branch_done;
  logic [BIN_FRAME_W-1:0] branch_frame;
  logic [BINS_PER_CYCLE-1:0][STEPS-1:0][1:0][FFT8_W-1:0] fft8_out;
  logic [BINS_PER_CYCLE-1:0] fft8_done;

  for (genvar lane = 0; lane < BINS_PER_CYCLE; lane++) begin : g_lane
    jh_chan_branch #(
        .TAPS     (TAPS_PER_BRANCH),
        .COEF_W   (COEF_W),
        .ACC_W    (ACC_W),
        .SHIFT    (COEF_FRAC - BRANCH_FRAC),
        .BRANCH_W (BRANCH_W),
        .PRODUCT_W(PRODUCT_W)
    ) u_branch (
        .clk            (clk),
        .rst_n          (rst_n),
        .select_valid   (select_valid_q),
        .select_last    (select_ctrl_q.step == LAST_STEP),
        .select_time    (select_time_q),
        .select_taps    (select_taps_q[lane]),
        .select_coefs_re(select_coefs_re_q[lane]),
        .select_coefs_im(select_coefs_im_q[lane]),
        .branch_fft_sums(branch_sums[lane]),
        .branch_fft_done(branch_done[lane])
    );

    jh_chan_fft8 #(
        .IN_W (BRANCH_W),
        .OUT_W(FFT8_W)
    ) u_fft8 (
        .clk         (clk),
        .rst_n       (rst_n),
        .branch_valid(branch_done[lane]),
        .branch_sums (branch_sums[lane]),
        .fft8_valid  (fft8_done[lane]),
        .fft8_out    (fft8_out[lane])
    );
  end

  // FRAME NUMBER OF THE TRANSFORM BLOCKS
  // A frame's number is held from its last read until its branch sums are complete, and then
  // until its 8-point transforms are, each a fixed number of cycles shorter than a frame.
  logic [BIN_FRAME_W-1:0] last_read_frame_q;
  logic [BIN_FRAME_W-1:0] block_frame_q;

  always_ff @(posedge clk) begin
    if (select_valid_q && (select_ctrl_q.step == LAST_STEP)) begin
      last_read_frame_q <= select_ctrl_q.frame;
    end
  end

  always_ff @(posedge clk) begin
    if (branch_done[0]) begin
      block_frame_q <= last_read_frame_q;
    end
  end

  assign branch_frame = block_frame_q;

  // TWIDDLES, 4-POINT TRANSFORM AND BIN ORDER
  logic combine_valid;
  logic [STEP_W-1:0] combine_index;
  logic [BIN_FRAME_W-1:0] combine_frame;
  jh_bin_cplx_t [BINS_PER_CYCLE-1:0] combine_bins;

  jh_chan_combine #(
      .IN_W(FFT8_W),
      .FRAC(BRANCH_FRAC)
  ) u_combine (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft8_valid   (&fft8_done),
      .fft8_frame   (branch_frame),
      .fft8_out     (fft8_out),
      .combine_valid(combine_valid),
      .combine_index(combine_index),
      .combine_frame(combine_frame),
      .combine_bins (combine_bins)
  );

  jh_chan_reorder u_reorder (
      .clk              (clk),
      .rst_n            (rst_n),
      .combine_valid    (combine_valid),
      .combine_index    (combine_index),
      .combine_frame    (combine_frame),
      .combine_bins     (combine_bins),
      .chan_select_valid(chan_select_valid),
      .chan_select_bins (chan_select_bins)
  );

endmodule
