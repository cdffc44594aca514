// Due list of armed contexts, kept sorted by due tick in flops; equal ticks keep arrival order.
module jh_report_order
  import jh_pkg::*;
#(
    parameter  int DEPTH   = NUM_CTX,
    parameter  int DATA_W  = 34,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic              insert_valid,
    input logic [TICK_W-1:0] insert_due,
    input logic [DATA_W-1:0] insert_data,

    input  logic              pop,
    output logic              head_valid,
    output logic [TICK_W-1:0] head_due,
    output logic [DATA_W-1:0] head_data
);

  logic [COUNT_W-1:0] count_q;
  logic [DEPTH-1:0][TICK_W-1:0] due_q;
  logic [DEPTH-1:0][DATA_W-1:0] data_q;

  // An entry stays ahead of the new one when its due tick is not later, by modular difference.
  logic [DEPTH:0] stays;
  logic [DEPTH-1:0][TICK_W-1:0] due_next;
  logic [DEPTH-1:0][DATA_W-1:0] data_next;
  logic pop_ok;

  assign pop_ok = pop && (count_q != '0);

  always_comb begin
    stays = '0;
    for (int i = 0; i < DEPTH; i++) begin
      logic [TICK_W-1:0] diff;
      diff = due_q[i] - insert_due;
      stays[i] = (COUNT_W'(i) < count_q) && (diff[TICK_W-1] || (diff == '0));
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      int j;
      j = i + int'(pop_ok);
      due_next[i] = due_q[i];
      data_next[i] = data_q[i];
      if (insert_valid) begin
        if (stays[j]) begin
          due_next[i]  = due_q[j];
          data_next[i] = data_q[j];
        end else if ((j == 0) || stays[j-1]) begin
          due_next[i]  = insert_due;
          data_next[i] = insert_data;
        end else begin
          due_next[i]  = due_q[j-1];
          data_next[i] = data_q[j-1];
        end
      end else if (j < DEPTH) begin
        due_next[i]  = due_q[j];
        data_next[i] = data_q[j];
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
