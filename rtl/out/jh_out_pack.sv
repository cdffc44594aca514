// Packs one lane's LLR groups into per-context words and queues them for the writer.
module jh_out_pack
  import jh_pkg::*;
#(
    parameter int LANE_CTX_W  = 4,
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic          demap_out_valid,
    input jh_llr_group_t demap_out_llr,

    output logic                               pack_word_valid,
    output logic [  LANE_CTX_W-1:0]            pack_word_slot,
    output logic [LLR_PER_BEAT-1:0][LLR_W-1:0] pack_word_data,
    output logic [             4:0]            pack_word_count,
    output logic                               pack_word_last,
    input  logic                               pack_word_pop
);

  localparam int LANE_CTX = 1 << LANE_CTX_W;
  localparam int MERGE_SLOTS = LLR_PER_BEAT + MAX_BITS_PER_SYM;
  localparam int FILL_W = $clog2(LLR_PER_BEAT);
  localparam int TOTAL_W = $clog2(MERGE_SLOTS + 1);
  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    logic [LANE_CTX_W-1:0] slot;
    logic [LLR_PER_BEAT-1:0][LLR_W-1:0] data;
    logic [4:0] count;
    logic last;
  } word_t;

  // INPUT STAGE
  // Each group is registered before its context lookup, because the merge and
  // the queue write take most of the cycle on their own.
  logic group_valid_q;
  jh_llr_group_t group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= demap_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (demap_out_valid) begin
      group_q <= demap_out_llr;
    end
  end

  // PER-CONTEXT ACCUMULATORS
  logic [LANE_CTX-1:0][LLR_PER_BEAT-1:0][LLR_W-1:0] acc_data_q;
  logic [LANE_CTX-1:0][FILL_W-1:0] acc_fill_q;

  logic [LANE_CTX_W-1:0] slot;
  logic [FILL_W-1:0] fill;
  logic [TOTAL_W-1:0] total;
  logic [MERGE_SLOTS-1:0][LLR_W-1:0] merged;

  assign slot  = group_q.ctx[LANE_CTX_W-1:0];
  assign fill  = group_q.first ? '0 : acc_fill_q[slot];
  assign total = TOTAL_W'(fill) + TOTAL_W'(group_q.count);

  // The new LLRs land after the ones already held.
  always_comb begin
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      merged[s] = '0;
      if (s < LLR_PER_BEAT && s < int'(fill)) begin
        merged[s] = acc_data_q[slot][s%LLR_PER_BEAT];
      end else begin
        for (int k = 0; k < MAX_BITS_PER_SYM; k++) begin
          if (s == int'(fill) + k && k < int'(group_q.count)) begin
            merged[s] = group_q.llr[k];
          end
        end
      end
    end
  end

  // WORDS OUT OF THIS GROUP
  // A group can complete a word and, at the end of a burst, leave a second
  // partial word behind it, so two words may be queued in one cycle.
  logic full_word;
  logic push_first;
  logic push_second;
  word_t first_word;
  word_t second_word;
  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] leftover;

  assign full_word = total >= TOTAL_W'(unsigned'(LLR_PER_BEAT));
  assign push_first = group_valid_q && (full_word || group_q.last);
  assign push_second = group_valid_q && group_q.last && (total > TOTAL_W'(unsigned'(LLR_PER_BEAT)));

  always_comb begin
    leftover = '0;
    leftover[MAX_BITS_PER_SYM-1:0] = merged[MERGE_SLOTS-1:LLR_PER_BEAT];
  end

  always_comb begin
    first_word.slot   = slot;
    first_word.data   = merged[LLR_PER_BEAT-1:0];
    first_word.count  = full_word ? 5'(unsigned'(LLR_PER_BEAT)) : total;
    first_word.last   = group_q.last && !push_second;
    second_word.slot  = slot;
    second_word.data  = leftover;
    second_word.count = total - TOTAL_W'(unsigned'(LLR_PER_BEAT));
    second_word.last  = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_fill_q <= '0;
    end else if (group_valid_q) begin
      if (group_q.last) begin
        acc_fill_q[slot] <= '0;
      end else if (full_word) begin
        acc_fill_q[slot] <= FILL_W'(total - TOTAL_W'(unsigned'(LLR_PER_BEAT)));
      end else begin
        acc_fill_q[slot] <= FILL_W'(total);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid_q) begin
      if (full_word) begin
        acc_data_q[slot] <= leftover;
      end else begin
        acc_data_q[slot] <= merged[LLR_PER_BEAT-1:0];
      end
    end
  end

  // WORD QUEUE
  word_t queue_mem[QUEUE_DEPTH];
  logic [PTR_W-1:0] queue_wr_q;
  logic [PTR_W-1:0] queue_rd_q;
  logic [PTR_W:0] queue_count_q;
  logic [1:0] push_count;
  logic queue_pop;

  assign push_count = 2'(push_first) + 2'(push_second);
  assign queue_pop  = pack_word_pop && (queue_count_q != '0);

  always_ff @(posedge clk) begin
    if (push_first) begin
      queue_mem[queue_wr_q] <= first_word;
    end
    if (push_second) begin
      queue_mem[queue_wr_q+1'b1] <= second_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      queue_wr_q    <= queue_wr_q + PTR_W'(push_count);
      queue_rd_q    <= queue_rd_q + PTR_W'(queue_pop);
      queue_count_q <= queue_count_q + (PTR_W + 1)'(push_count) - (PTR_W + 1)'(queue_pop);
    end
  end

  word_t head;
  assign head = queue_mem[queue_rd_q];
  assign pack_word_valid = queue_count_q != '0;
  assign pack_word_slot = head.slot;
  assign pack_word_data = head.data;
  assign pack_word_count = head.count;
  assign pack_word_last = head.last;

endmodule
