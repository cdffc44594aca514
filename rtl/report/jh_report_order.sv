// Due list of armed records in flops, sorted by due tick, then frame, then plan index.
module jh_report_order
  import jh_pkg::*;
#(
    parameter  int DEPTH   = NUM_CTX,
    parameter  int DATA_W  = 34,
    parameter  int DUE_W   = TICK_W,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic              insert_valid,
    input logic [ DUE_W-1:0] insert_due,
    input logic [DATA_W-1:0] insert_data,

    input  logic              pop,
    output logic              head_valid,
    output logic [ DUE_W-1:0] head_due,
    output logic [DATA_W-1:0] head_data
);

  logic [COUNT_W-1:0] count_q;
  logic [DEPTH-1:0][DUE_W-1:0] due_q;
  logic [DEPTH-1:0][DATA_W-1:0] data_q;

  // The top bits of a word are its frame and plan index. An entry stays ahead of the new one
  // when its due tick is earlier, by modular difference, or equal with an earlier frame or a
  // lower index, because arms come in arm order rather than plan order.
  localparam int KEY_W = FRAME_NUM_W + PLAN_IDX_W;
  logic [FRAME_NUM_W-1:0] insert_frame;
  logic [ PLAN_IDX_W-1:0] insert_index;

  assign {insert_frame, insert_index} = insert_data[DATA_W-1-:KEY_W];

  logic [DEPTH:0] stays;
  logic [DEPTH-1:0][DUE_W-1:0] due_next;
  logic [DEPTH-1:0][DATA_W-1:0] data_next;
  logic pop_ok;

  assign pop_ok = pop && (count_q != '0);

  always_comb begin
    stays = '0;
    for (int i = 0; i < DEPTH; i++) begin
      logic [DUE_W-1:0] diff;
      logic [FRAME_NUM_W-1:0] frame;
      logic [PLAN_IDX_W-1:0] index;
      logic [FRAME_NUM_W-1:0] frame_diff;
      logic key_before;
      diff = due_q[i] - insert_due;
      {frame, index} = data_q[i][DATA_W-1-:KEY_W];
      frame_diff = frame - insert_frame;
      key_before = (frame_diff != '0) ? frame_diff[FRAME_NUM_W-1] : (index < insert_index);
      stays[i] = (COUNT_W'($unsigned(i)) < count_q) &&
          (diff[DUE_W-1] || ((diff == '0) && key_before));
    end
  end

  // Slot k of the list after the insert, for k from 0 to DEPTH
  logic [DEPTH:0][ DUE_W-1:0] due_ins;
  logic [DEPTH:0][DATA_W-1:0] data_ins;

  for (genvar k = 0; k <= DEPTH; k++) begin : g_insert
    logic take_new;
    if (k == 0) begin : g_first
      assign take_new = !stays[0];
    end else begin : g_rest
      assign take_new = !stays[k] && stays[k-1];
    end
    if (k == DEPTH) begin : g_end
      assign due_ins[k]  = take_new ? insert_due : due_q[k-1];
      assign data_ins[k] = take_new ? insert_data : data_q[k-1];
    end else if (k == 0) begin : g_head
      assign due_ins[k]  = take_new ? insert_due : due_q[k];
      assign data_ins[k] = take_new ? insert_data : data_q[k];
    end else begin : g_mid
      assign due_ins[k]  = stays[k] ? due_q[k] : (take_new ? insert_due : due_q[k-1]);
      assign data_ins[k] = stays[k] ? data_q[k] : (take_new ? insert_data : data_q[k-1]);
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_next
    logic [ DUE_W-1:0] due_shift;
    logic [DATA_W-1:0] data_shift;
    if (i == DEPTH - 1) begin : g_last
      assign due_shift  = due_q[i];
      assign data_shift = data_q[i];
    end else begin : g_inner
      assign due_shift  = due_q[i+1];
      assign data_shift = data_q[i+1];
    end
    always_comb begin
      if (insert_valid) begin
        due_next[i]  = pop_ok ? due_ins[i+1] : due_ins[i];
        data_next[i] = pop_ok ? data_ins[i+1] : data_ins[i];
      end else begin
        due_next[i]  = pop_ok ? due_shift : due_q[i];
        data_next[i] = pop_ok ? data_shift : data_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(insert_valid) - COUNT_W'(pop_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid || pop_ok) begin
      due_q  <= due_next;
      data_q <= data_next;
    end
  end

  assign head_valid = count_q != '0;
  assign head_due   = due_q[0];
  assign head_data  = data_q[0];

endmodule
