// First-word-fall-through FIFO on a registered-read RAM with a two-word output queue.
module jh_report_fifo #(
    parameter  int DEPTH = 512,
    parameter  int WIDTH = 128,
    localparam int PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    output logic             push_accept,

    input  logic             pop,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data
);

  logic [PTR_W:0] count_q;
  logic [PTR_W:0] ram_count_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic landing_q;
  logic [1:0] queue_valid_q;
  logic [1:0][WIDTH-1:0] queue_q;
  logic [WIDTH-1:0] ram_rdata;

  logic pop_ok;
  logic full;
  logic [1:0] kept;
  logic direct;
  logic ram_write;
  logic ram_read;

  assign pop_ok = pop && queue_valid_q[0];
  assign full = count_q == (PTR_W + 1)'($unsigned(DEPTH));
  assign push_accept = push_valid && (!full || pop_ok);
  assign kept = 2'(queue_valid_q[0]) + 2'(queue_valid_q[1]) - 2'(pop_ok);

  // Words go straight to the queue only when nothing older is in the RAM or on its way out.
  assign direct = push_accept && (ram_count_q == '0) && !landing_q && (kept < 2'd2);
  assign ram_write = push_accept && !direct;
  assign ram_read = (ram_count_q != '0) && ((kept + 2'(landing_q)) <= 2'd1);

  jh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rdata)
  );

  // OUTPUT QUEUE
  logic [1:0] queue_valid_next;
  logic [1:0][WIDTH-1:0] queue_next;

  always_comb begin
    queue_valid_next = '0;
    queue_next = queue_q;
    if (pop_ok) begin
      queue_valid_next[0] = queue_valid_q[1];
      queue_next[0] = queue_q[1];
    end else begin
      queue_valid_next = queue_valid_q;
    end
    if (landing_q) begin
      if (!queue_valid_next[0]) begin
        queue_valid_next[0] = 1'b1;
        queue_next[0] = ram_rdata;
      end else begin
        queue_valid_next[1] = 1'b1;
        queue_next[1] = ram_rdata;
      end
    end
    if (direct) begin
      if (!queue_valid_next[0]) begin
        queue_valid_next[0] = 1'b1;
        queue_next[0] = push_data;
      end else begin
        queue_valid_next[1] = 1'b1;
        queue_next[1] = push_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      ram_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      landing_q <= 1'b0;
      queue_valid_q <= '0;
    end else begin
      count_q <= count_q + (PTR_W + 1)'(push_accept) - (PTR_W + 1)'(pop_ok);
      ram_count_q <= ram_count_q + (PTR_W + 1)'(ram_write) - (PTR_W + 1)'(ram_read);
      wr_ptr_q <= wr_ptr_q + PTR_W'(ram_write);
      rd_ptr_q <= rd_ptr_q + PTR_W'(ram_read);
      landing_q <= ram_read;
      queue_valid_q <= queue_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    queue_q <= queue_next;
  end

  assign head_valid = queue_valid_q[0];
  assign head_data  = queue_q[0];

endmodule
