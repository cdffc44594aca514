// Per-context queues of matched-filter outputs, read by the loop engine like the hold buffer.
module jh_loops_mf_buffer
  import jh_pkg::*;
  import jh_loops_pkg::*;
  import jh_select_pkg::out_tag_t;
#(
    parameter logic [PIPE_W-1:0] PIPE = '0
) (
    input logic clk,
    input logic rst_n,

    input logic         mf_buffer_valid,
    input out_tag_t     mf_buffer_tag,
    input mf_cplx_t     mf_buffer_sample,

    input logic              plan_mf_release_valid,
    input logic [SLOT_W-1:0] plan_mf_release_slot,

    input  logic                                engine_mf_pop_valid,
    input  logic           [        SLOT_W-1:0] engine_mf_pop_slot,
    output logic       [SLOTS_PER_PIPE-1:0] mf_engine_ready,
    output logic                            mf_engine_valid,
    output mf_sample_t                      mf_engine_sample
);

  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int PTR_W = $clog2(MF_BUFFER_DEPTH);
  localparam int FILL_W = $clog2(MF_BUFFER_DEPTH + 1);

  typedef struct packed {
    logic [SAMPLE_IDX_W-1:0] index;
    logic last;
    mf_cplx_t data;
  } entry_t;

  entry_t [SLOTS_PER_PIPE-1:0][MF_BUFFER_DEPTH-1:0] entry_q;
  logic [SLOTS_PER_PIPE-1:0][PTR_W-1:0] write_ptr_q;
  logic [SLOTS_PER_PIPE-1:0][PTR_W-1:0] read_ptr_q;
  logic [SLOTS_PER_PIPE-1:0][FILL_W-1:0] fill_q;

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      fill_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (plan_mf_release_valid && plan_mf_release_slot == SLOT_W'(s)) begin
          write_ptr_q[s] <= '0;
          read_ptr_q[s] <= '0;
          fill_q[s] <= '0;
        end else begin
          if (mf_buffer_valid && mf_buffer_tag.slot == SLOT_W'(s)) begin
            write_ptr_q[s] <= write_ptr_q[s] + 1'b1;
          end
          if (engine_mf_pop_valid && engine_mf_pop_slot == SLOT_W'(s)) begin
            read_ptr_q[s] <= read_ptr_q[s] + 1'b1;
          end
          fill_q[s] <= fill_q[s] +
              FILL_W'(mf_buffer_valid && mf_buffer_tag.slot == SLOT_W'(s)) -
              FILL_W'(engine_mf_pop_valid && engine_mf_pop_slot == SLOT_W'(s));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mf_buffer_valid) begin
      entry_q[mf_buffer_tag.slot][write_ptr_q[mf_buffer_tag.slot]] <= '{
          index: mf_buffer_tag.index,
          last: mf_buffer_tag.last,
          data: mf_buffer_sample
      };
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) mf_engine_ready[s] = fill_q[s] != '0;
  end

  // READ
  // Data leaves HOLD_READ_LATENCY cycles after the pop, as it does from the hold buffer.
  logic read_valid_q;
  entry_t read_entry_q;
  logic [SLOT_W-1:0] read_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      mf_engine_valid <= 1'b0;
    end else begin
      read_valid_q <= engine_mf_pop_valid;
      mf_engine_valid <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_mf_pop_valid) begin
      read_entry_q <= entry_q[engine_mf_pop_slot][read_ptr_q[engine_mf_pop_slot]];
      read_slot_q <= engine_mf_pop_slot;
    end
    if (read_valid_q) begin
      mf_engine_sample.ctx <= {PIPE, read_slot_q};
      mf_engine_sample.index <= read_entry_q.index;
      mf_engine_sample.last <= read_entry_q.last;
      mf_engine_sample.data <= read_entry_q.data;
    end
  end

endmodule
