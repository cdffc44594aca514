// Hold buffer of one pipe, a circular buffer of wideband samples per slot in one RAM.
module jh_hold_pipe
  import jh_pkg::*;
#(
    parameter int PIPE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic            select_hold_valid,
    input jh_wide_sample_t select_hold_sample,

    input logic        sob_hold_outcome_valid,
    input jh_outcome_t sob_hold_outcome,

    input logic              plan_hold_release_valid,
    input logic [SLOT_W-1:0] plan_hold_release_slot,

    input logic              loops_hold_pop_valid,
    input logic [SLOT_W-1:0] loops_hold_pop_slot,

    output logic            [SLOTS_PER_PIPE-1:0] hold_loops_ready,
    output logic                                 hold_loops_valid,
    output jh_wide_sample_t                      hold_loops_sample
);

  localparam int DEPTH_W = $clog2(HOLD_DEPTH);
  localparam int ADDR_W = SLOT_W + DEPTH_W;
  localparam int SCALED_W = SAMPLE_IDX_W + 3;  // (start_index + 120) x 125 / 32
  localparam int THIRD_W = 19;
  localparam int PRODUCT_W = SCALED_W + THIRD_W;
  localparam logic [SAMPLE_IDX_W:0] StartOffset = (SAMPLE_IDX_W + 1)'(2 * PREAMBLE_LEN - HOLD_HISTORY);
  // floor(z / 3) as z x 174763 / 2^19, exact for every z below 2^19
  localparam logic [THIRD_W-1:0] ThirdScale = THIRD_W'(174763);
  localparam int THIRD_SHIFT = 19;
  localparam logic [SAMPLE_IDX_W-1:0] FilterHistory = SAMPLE_IDX_W'(MF_HISTORY);
  localparam logic [SAMPLE_IDX_W-1:0] IndexOne = SAMPLE_IDX_W'(1);

  typedef struct packed {
    logic last;
    jh_bin_cplx_t data;
  } hold_word_t;

  // FIRST SAMPLE OF A DETECTION
  // m0 = floor((start_index + 120) x 125 / 96) - MF_HISTORY, taken in two stages.
  logic [SAMPLE_IDX_W:0] start_sum;
  logic [SAMPLE_IDX_W+7:0] start_times;
  logic detect_valid_d1;
  logic [SLOT_W-1:0] detect_slot_d1;
  logic [SCALED_W-1:0] detect_scaled_d1;
  logic detect_valid_d2;
  logic [SLOT_W-1:0] detect_slot_d2;
  logic [PRODUCT_W-1:0] detect_product_d2;
  logic [SAMPLE_IDX_W-1:0] detect_first_d2;
  logic detect_in;

  assign detect_in = sob_hold_outcome_valid && sob_hold_outcome.detected;
  assign start_sum = (SAMPLE_IDX_W + 1)'(sob_hold_outcome.start_index) + StartOffset;
  assign start_times = ((SAMPLE_IDX_W + 8)'(start_sum) << 7) - ((SAMPLE_IDX_W + 8)'(start_sum) << 2)
      + (SAMPLE_IDX_W + 8)'(start_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detect_valid_d1 <= 1'b0;
      detect_valid_d2 <= 1'b0;
    end else begin
      detect_valid_d1 <= detect_in;
      detect_valid_d2 <= detect_valid_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (detect_in) begin
      detect_slot_d1   <= sob_hold_outcome.ctx[SLOT_W-1:0];
      detect_scaled_d1 <= SCALED_W'(start_times >> 5);
    end
  end

  always_ff @(posedge clk) begin
    if (detect_valid_d1) begin
      detect_slot_d2    <= detect_slot_d1;
      detect_product_d2 <= PRODUCT_W'(detect_scaled_d1) * PRODUCT_W'(ThirdScale);
    end
  end

  assign detect_first_d2 = SAMPLE_IDX_W'(detect_product_d2 >> THIRD_SHIFT) - FilterHistory;

  // READ PIPELINE STATE
  logic pop_valid_q1;
  logic [SLOT_W-1:0] pop_slot_q1;
  logic [SAMPLE_IDX_W-1:0] pop_index_q1;

  // SLOT STATE
  logic [SLOTS_PER_PIPE-1:0] slot_active;
  logic [SLOTS_PER_PIPE-1:0][SAMPLE_IDX_W-1:0] slot_write_next;
  logic [SLOTS_PER_PIPE-1:0][SAMPLE_IDX_W-1:0] slot_read_index;
  logic [SLOTS_PER_PIPE-1:0] slot_load;

  logic [SLOT_W-1:0] write_slot;
  logic [SLOT_W-1:0] outcome_slot;

  assign write_slot   = select_hold_sample.ctx[SLOT_W-1:0];
  assign outcome_slot = sob_hold_outcome.ctx[SLOT_W-1:0];

  for (genvar slot = 0; slot < SLOTS_PER_PIPE; slot++) begin : g_slot
    localparam logic [SLOT_W-1:0] SlotId = SLOT_W'(slot);
    logic write_here;
    logic popped_here;
    logic clear_here;
    logic [SAMPLE_IDX_W-1:0] level;

    assign write_here = select_hold_valid && (write_slot == SlotId);
    // The read index steps in the cycle after its pop, which keeps the port off the
    // incrementer. A slot is popped at most once per 8 cycles, so no pop sees a stale index.
    assign popped_here = pop_valid_q1 && (pop_slot_q1 == SlotId);
    assign slot_load[slot] = detect_valid_d2 && (detect_slot_d2 == SlotId);
    // A miss and a release both empty the slot.
    assign clear_here = (plan_hold_release_valid && (plan_hold_release_slot == SlotId)) ||
        (sob_hold_outcome_valid && !sob_hold_outcome.detected && (outcome_slot == SlotId));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_active[slot] <= 1'b0;
      end else if (clear_here) begin
        slot_active[slot] <= 1'b0;
      end else if (slot_load[slot]) begin
        slot_active[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_write_next[slot] <= '0;
      end else if (write_here) begin
        slot_write_next[slot] <= select_hold_sample.index + IndexOne;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_read_index[slot] <= '0;
      end else if (slot_load[slot]) begin
        slot_read_index[slot] <= detect_first_d2;
      end else if (popped_here) begin
        slot_read_index[slot] <= slot_read_index[slot] + IndexOne;
      end
    end

    // Both indices are modular, so the sign of the level says whether the reader is ahead.
    assign level = slot_write_next[slot] - slot_read_index[slot];
    assign hold_loops_ready[slot] = slot_active[slot] && (level != '0) && !level[SAMPLE_IDX_W-1];
  end

  // BUFFER
  hold_word_t write_word;
  hold_word_t read_word;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [SAMPLE_IDX_W-1:0] pop_index;

  assign write_word.last = select_hold_sample.last;
  assign write_word.data = select_hold_sample.data;
  assign write_addr = {write_slot, select_hold_sample.index[DEPTH_W-1:0]};
  assign pop_index = slot_read_index[loops_hold_pop_slot];
  assign read_addr = {loops_hold_pop_slot, pop_index[DEPTH_W-1:0]};

  jh_ram_1r1w #(
      .DEPTH(SLOTS_PER_PIPE * HOLD_DEPTH),
      .WIDTH($bits(hold_word_t))
  ) u_buffer (
      .clk    (clk),
      .wr_en  (select_hold_valid),
      .wr_addr(write_addr),
      .wr_data(write_word),
      .rd_en  (loops_hold_pop_valid),
      .rd_addr(read_addr),
      .rd_data(read_word)
  );

  // READ PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid_q1 <= 1'b0;
      hold_loops_valid <= 1'b0;
    end else begin
      pop_valid_q1 <= loops_hold_pop_valid;
      hold_loops_valid <= pop_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (loops_hold_pop_valid) begin
      pop_slot_q1  <= loops_hold_pop_slot;
      pop_index_q1 <= pop_index;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid_q1) begin
      hold_loops_sample.ctx   <= {PIPE_W'(PIPE), pop_slot_q1};
      hold_loops_sample.index <= pop_index_q1;
      hold_loops_sample.last  <= read_word.last;
      hold_loops_sample.data  <= read_word.data;
    end
  end

endmodule
