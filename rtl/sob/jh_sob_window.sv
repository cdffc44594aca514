// Preamble windows of one pipe, stored compressed and expanded to one scale per step.
module jh_sob_window
  import jh_pkg::*;
  import jh_sob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           select_sob_valid,
    input jh_sel_sample_t select_sob_sample,

    output logic      window_corr_valid,
    output sob_meta_t window_corr_meta,                   // one cycle after its samples
    output sob_x_t    window_corr_samples[WINDOW_LEN][2]  // [j][0] real, [j][1] imaginary
);

  localparam int WORD_W = WINDOW_LEN * $bits(sob_stored_t);
  localparam int POWER_IN_W = 2 * SOB_MANT_W + 1 + 2 * EXP_MAX;
  localparam bit [SAMPLE_IDX_W-1:0] WINDOW_FULL = SAMPLE_IDX_W'(WINDOW_LEN);

  localparam bit [SEL_EXP_W-1:0] EXP_TOP = SEL_EXP_W'(EXP_MAX);
  localparam logic signed [SEL_W-1:0] LIMIT_HIGH = 2 ** (SOB_MANT_W - 1) - 1;
  localparam logic signed [SEL_W-1:0] LIMIT_LOW = -(2 ** (SOB_MANT_W - 1));
  localparam logic signed [SOB_MANT_W-1:0] STORED_HIGH = 2 ** (SOB_MANT_W - 1) - 1;
  localparam logic signed [SOB_MANT_W-1:0] STORED_LOW = -(2 ** (SOB_MANT_W - 1));
  localparam bit [TAG_W-1:0] TAG_STEP = TAG_W'(1);
  localparam int READ_COPIES = 4;  // copies of the energy read select
  localparam int COPY_W = ENERGY_W / READ_COPIES;
  localparam int LOW_W = ENERGY_W / 2;
  localparam int HIGH_W = ENERGY_W - LOW_W;
  localparam int HIGH_IN_W = POWER_IN_W - LOW_W;

  function automatic logic signed [SOB_MANT_W-1:0] compress(logic signed [SEL_W-1:0] value,
                                                            logic [SEL_EXP_W-1:0] exponent);
    logic signed [SEL_W-1:0] shifted;
    shifted = value >>> (EXP_TOP - exponent);
    if (shifted > LIMIT_HIGH) begin
      return STORED_HIGH;
    end else if (shifted < LIMIT_LOW) begin
      return STORED_LOW;
    end
    return signed'(shifted[SOB_MANT_W-1:0]);
  endfunction

  function automatic logic [POWER_IN_W-1:0] stored_power(sob_stored_t value);
    logic signed [2*SOB_MANT_W-1:0] re_square;
    logic signed [2*SOB_MANT_W-1:0] im_square;
    logic [2*SOB_MANT_W:0] mantissa_power;
    re_square = value.re * value.re;
    im_square = value.im * value.im;
    mantissa_power = {1'b0, re_square} + {1'b0, im_square};
    return POWER_IN_W'(mantissa_power) << {EXP_TOP - value.exponent, 1'b0};
  endfunction

  if (ENERGY_W % READ_COPIES != 0) begin : g_copy_check
    $error("the energy read select must cover whole slices of the energy");
  end

  // STAGE 0: READ REQUEST AND COMPRESSION
  logic                           valid_q1;
  logic        [      SLOT_W-1:0] slot_q1;
  logic        [SAMPLE_IDX_W-1:0] index_q1;
  logic                           last_q1;
  sob_stored_t                    incoming_q1;
  logic        [   SEL_EXP_W-1:0] exponent_in;
  logic        [      WORD_W-1:0] word_read;

  assign exponent_in = (select_sob_sample.exponent > EXP_TOP) ? EXP_TOP : select_sob_sample.exponent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= select_sob_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (select_sob_valid) begin
      slot_q1 <= select_sob_sample.ctx[SLOT_W-1:0];
      index_q1 <= select_sob_sample.index;
      last_q1 <= select_sob_sample.last;
      incoming_q1.exponent <= exponent_in;
      incoming_q1.re <= compress(select_sob_sample.data.re, exponent_in);
      incoming_q1.im <= compress(select_sob_sample.data.im, exponent_in);
    end
  end

  // The energy read select is decoded here, one bit per slot and none at sample 0, and kept in
  // copies that each drive a slice of the read. The copies are kept because synthesis
  // otherwise joins equal registers into one select of too many loads.
  (* keep *) logic [SLOTS_PER_PIPE-1:0] energy_pick_q1[READ_COPIES];
  logic [SLOTS_PER_PIPE-1:0] energy_pick;

  assign energy_pick = (select_sob_sample.index == '0) ?
      '0 : SLOTS_PER_PIPE'(1) << select_sob_sample.ctx[SLOT_W-1:0];

  for (genvar copy = 0; copy < READ_COPIES; copy++) begin : g_pick
    always_ff @(posedge clk) begin
      if (select_sob_valid) begin
        energy_pick_q1[copy] <= energy_pick;
      end
    end
  end

  // STAGE 1: SHIFT AND WRITE BACK
  // The next sample of the same context must not be read before this write, which the
  // select schedule guarantees by spacing a context's samples.
  logic        [WORD_W-1:0] word_shifted;
  sob_stored_t              leaving;

  assign word_shifted = {incoming_q1, word_read[WORD_W-1:$bits(sob_stored_t)]};
  assign leaving = word_read[$bits(sob_stored_t)-1:0];

  jh_ram_1r1w #(
      .DEPTH(SLOTS_PER_PIPE),
      .WIDTH(WORD_W)
  ) u_window (
      .clk    (clk),
      .wr_en  (valid_q1),
      .wr_addr(slot_q1),
      .wr_data(word_shifted),
      .rd_en  (select_sob_valid),
      .rd_addr(select_sob_sample.ctx[SLOT_W-1:0]),
      .rd_data(word_read)
  );

  logic                    valid_q2;
  logic [      SLOT_W-1:0] slot_q2;
  logic [SAMPLE_IDX_W-1:0] index_q2;
  logic                    last_q2;
  logic [      WORD_W-1:0] word_q2;
  logic [  POWER_IN_W-1:0] power_in_q2;
  logic [  POWER_IN_W-1:0] power_out_q2;
  logic [    ENERGY_W-1:0] energy_base_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  // The context's energy is read here, two stages ahead of its write. The spacing of a
  // context's samples keeps this read behind the write of the sample before.
  // Positions older than sample 0 still hold an earlier context and are read as zero.
  logic [SLOTS_PER_PIPE-1:0][ENERGY_W-1:0] slot_energy;
  logic [ENERGY_W-1:0] energy_read;

  always_comb begin
    energy_read = '0;
    for (int copy = 0; copy < READ_COPIES; copy++) begin
      for (int slot = 0; slot < SLOTS_PER_PIPE; slot++) begin
        energy_read[copy*COPY_W+:COPY_W] |= slot_energy[slot][copy*COPY_W+:COPY_W] &
            {COPY_W{energy_pick_q1[copy][slot]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      slot_q2 <= slot_q1;
      index_q2 <= index_q1;
      last_q2 <= last_q1;
      word_q2 <= word_shifted;
      power_in_q2 <= stored_power(incoming_q1);
      power_out_q2 <= (index_q1 >= WINDOW_FULL) ? stored_power(leaving) : '0;
      energy_base_q2 <= energy_read;
    end
  end

  // STAGE 2: EXPANSION AND LOW ENERGY HALF
  // The energy update is split at bit LOW_W with its carry registered, because the 40-bit sum
  // of three terms does not fit one cycle. The carry into the high half is -1, 0 or +1.
  logic signed [LOW_W+1:0] base_low;
  logic signed [LOW_W+1:0] power_in_low;
  logic signed [LOW_W+1:0] power_out_low;
  logic signed [LOW_W+1:0] low_sum;

  assign base_low = signed'({2'b00, energy_base_q2[LOW_W-1:0]});
  assign power_in_low = signed'({2'b00, power_in_q2[LOW_W-1:0]});
  assign power_out_low = signed'({2'b00, power_out_q2[LOW_W-1:0]});
  assign low_sum = base_low + power_in_low - power_out_low;

  logic                           valid_q3;
  logic        [      SLOT_W-1:0] slot_q3;
  logic        [SAMPLE_IDX_W-1:0] index_q3;
  logic                           last_q3;
  logic        [       LOW_W-1:0] energy_low_q3;
  logic signed [             1:0] energy_carry_q3;
  logic        [      HIGH_W-1:0] base_high_q3;
  logic        [   HIGH_IN_W-1:0] power_in_high_q3;
  logic        [   HIGH_IN_W-1:0] power_out_high_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      slot_q3 <= slot_q2;
      index_q3 <= index_q2;
      last_q3 <= last_q2;
      energy_low_q3 <= low_sum[LOW_W-1:0];
      energy_carry_q3 <= signed'(low_sum[LOW_W+1:LOW_W]);
      base_high_q3 <= energy_base_q2[ENERGY_W-1:LOW_W];
      power_in_high_q3 <= power_in_q2[POWER_IN_W-1:LOW_W];
      power_out_high_q3 <= power_out_q2[POWER_IN_W-1:LOW_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_corr_valid <= 1'b0;
    end else begin
      window_corr_valid <= valid_q2;
    end
  end

  for (genvar position = 0; position < WINDOW_LEN; position++) begin : g_expand
    localparam bit [SAMPLE_IDX_W-1:0] OLDEST = SAMPLE_IDX_W'(WINDOW_LEN - 1 - position);
    sob_stored_t stored;
    logic        present;

    assign stored = word_q2[position*$bits(sob_stored_t)+:$bits(sob_stored_t)];
    if (position == WINDOW_LEN - 1) begin : g_newest
      assign present = 1'b1;
    end else begin : g_older
      assign present = index_q2 >= OLDEST;
    end

    always_ff @(posedge clk) begin
      if (valid_q2) begin
        window_corr_samples[position][0] <= present ?
            sob_x_t'(stored.re) <<< (EXP_TOP - stored.exponent) : sob_x_t'(0);
        window_corr_samples[position][1] <= present ?
            sob_x_t'(stored.im) <<< (EXP_TOP - stored.exponent) : sob_x_t'(0);
      end
    end
  end

  // STAGE 3: HIGH ENERGY HALF AND STEP RECORD
  logic [  HIGH_W-1:0] energy_high;
  logic [ENERGY_W-1:0] energy_next;

  assign energy_high = base_high_q3 + HIGH_W'(power_in_high_q3) - HIGH_W'(power_out_high_q3) +
      {{(HIGH_W - 2) {energy_carry_q3[1]}}, energy_carry_q3};
  assign energy_next = {energy_high, energy_low_q3};

  for (genvar slot = 0; slot < SLOTS_PER_PIPE; slot++) begin : g_energy
    localparam bit [SLOT_W-1:0] SLOT_ID = SLOT_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_energy[slot] <= '0;
      end else if (valid_q3 && (slot_q3 == SLOT_ID)) begin
        slot_energy[slot] <= energy_next;
      end
    end
  end

  logic [TAG_W-1:0] step_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_tag <= '0;
    end else if (valid_q3) begin
      step_tag <= step_tag + TAG_STEP;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      window_corr_meta.slot <= slot_q3;
      window_corr_meta.index <= index_q3;
      window_corr_meta.last <= last_q3;
      window_corr_meta.energy <= energy_next;
      window_corr_meta.tag <= step_tag;
    end
  end

endmodule
