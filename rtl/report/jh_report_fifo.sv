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

  logic full;

  assign full = count_q == (PTR_W + 1)'($unsigned(DEPTH));

  // NEXT STATE FOR EITHER POP
  // The pop comes late in the cycle from the user's choice, so the next state is worked out
  // for both of its values and picked last.
  logic [1:0] push_accept_case;
  logic [1:0] ram_write_case;
  logic [1:0] ram_read_case;
  logic [1:0][PTR_W:0] count_case;
  logic [1:0][PTR_W:0] ram_count_case;
  logic [1:0][1:0] queue_valid_case;
  logic [1:0][1:0][WIDTH-1:0] queue_case;

  for (genvar p = 0; p < 2; p++) begin : g_case
    logic pop_ok;
    logic [1:0] kept;
    logic direct;

    assign pop_ok = (p == 1) && queue_valid_q[0];
    assign push_accept_case[p] = push_valid && (!full || pop_ok);
    assign kept = 2'(queue_valid_q[0]) + 2'(queue_valid_q[1]) - 2'(pop_ok);

    // Words go straight to the queue only when nothing older is in the RAM or on its way out.
    assign direct = push_accept_case[p] && (ram_count_q == '0) && !landing_q && (kept < 2'd2);
    assign ram_write_case[p] = push_accept_case[p] && !direct;
    assign ram_read_case[p] = (ram_count_q != '0) && ((kept + 2'(landing_q)) <= 2'd1);

    assign count_case[p] = count_q + (PTR_W + 1)'(push_accept_case[p]) - (PTR_W + 1)'(pop_ok);
    assign ram_count_case[p] = ram_count_q + (PTR_W + 1)'(ram_write_case[p]) -
        (PTR_W + 1)'(ram_read_case[p]);

    always_comb begin
      queue_valid_case[p] = '0;
      queue_case[p] = queue_q;
      if (pop_ok) begin
        queue_valid_case[p][0] = queue_valid_q[1];
        queue_case[p][0] = queue_q[1];
      end else begin
        queue_valid_case[p] = queue_valid_q;
      end
      if (landing_q) begin
        if (!queue_valid_case[p][0]) begin
          queue_valid_case[p][0] = 1'b1;
          queue_case[p][0] = ram_rdata;
        end else begin
          queue_valid_case[p][1] = 1'b1;
          queue_case[p][1] = ram_rdata;
        end
      end
      if (direct) begin
        if (!queue_valid_case[p][0]) begin
          queue_valid_case[p][0] = 1'b1;
          queue_case[p][0] = push_data;
        end else begin
          queue_valid_case[p][1] = 1'b1;
          queue_case[p][1] = push_data;
        end
      end
    end
  end

  logic ram_write;
  logic ram_read;

  assign push_accept = push_accept_case[pop];
  assign ram_write = ram_write_case[pop];
  assign ram_read = ram_read_case[pop];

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      ram_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      landing_q <= 1'b0;
      queue_valid_q <= '0;
    end else begin
      count_q <= count_case[pop];
      ram_count_q <= ram_count_case[pop];
      wr_ptr_q <= wr_ptr_q + PTR_W'(ram_write);
      rd_ptr_q <= rd_ptr_q + PTR_W'(ram_read);
      landing_q <= ram_read;
      queue_valid_q <= queue_valid_case[pop];
    end
  end

  always_ff @(posedge clk) begin
    queue_q <= queue_case[pop];
  end

  assign head_valid = queue_valid_q[0];
  assign head_data  = queue_q[0];

endmodule
