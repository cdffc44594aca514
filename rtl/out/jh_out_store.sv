// Paged storage of the soft-bit words: the free pages, the page links and the four buffer banks.
module jh_out_store
  import jh_pkg::*;
  import jh_out_pkg::*;
#(
    parameter int NUM_PAGES = OUT_PAGES  // smaller only in unit tests
) (
    input logic clk,
    input logic rst_n,

    input  out_write_t                               writer_store_write,
    input  logic       [LLR_PER_BEAT-1:0][LLR_W-1:0] lanes_store_data,
    output logic                                     store_writer_pool_valid,
    output logic       [      PAGE_W-1:0]            store_writer_pool_page,

    input  logic                     reader_read,
    input  logic [PAGE_W+WORD_W-1:0] reader_addr,
    // The banks take only the word address within a bank from the next address.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [PAGE_W+WORD_W-1:0] reader_addr_next,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     reader_hold,
    output logic [       AXIS_W-1:0] reader_rdata,

    input  logic              link_read,
    input  logic [PAGE_W-1:0] link_addr,
    output logic [PAGE_W-1:0] link_rdata,

    input logic              page_free,
    input logic [PAGE_W-1:0] page_free_num
);

  localparam int BANKS = 4;
  localparam int BANK_W = 2;
  localparam int BANK_DEPTH = NUM_PAGES * OUT_PAGE_WORDS / BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int PAGE_ADDR_W = $clog2(NUM_PAGES);

  // FREE PAGES
  // Pages never used since reset are handed out by a counter, so the free
  // list needs no initialization.
  logic [FREE_W-1:0] fresh_q;
  logic free_list_valid;
  logic [PAGE_W-1:0] free_list_head;
  // The fill level is watched by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_list_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign store_writer_pool_valid = free_list_valid || (fresh_q != FREE_W'(unsigned'(NUM_PAGES)));
  assign store_writer_pool_page  = free_list_valid ? free_list_head : fresh_q[PAGE_W-1:0];

  jh_out_fifo #(
      .DEPTH(NUM_PAGES),
      .WIDTH(PAGE_W)
  ) u_free_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (page_free),
      .push_data (page_free_num),
      .full      (free_list_full),
      .head_valid(free_list_valid),
      .head_data (free_list_head),
      .pop       (writer_store_write.take && free_list_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (writer_store_write.take && !free_list_valid) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // PAGE LINKS
  // A link is written a cycle after its page is taken, like the buffer words,
  // and long before the reader can follow it.
  logic link_write_q;
  logic [PAGE_ADDR_W-1:0] link_write_addr_q;
  logic [PAGE_W-1:0] link_write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_write_q <= 1'b0;
    end else begin
      link_write_q <= writer_store_write.link;
    end
  end

  always_ff @(posedge clk) begin
    if (writer_store_write.valid) begin
      link_write_addr_q <= writer_store_write.last_page[PAGE_ADDR_W-1:0];
      link_write_data_q <= store_writer_pool_page;
    end
  end

  jh_ram_1r1w #(
      .DEPTH(NUM_PAGES),
      .WIDTH(PAGE_W)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (link_write_q),
      .wr_addr(link_write_addr_q),
      .wr_data(link_write_data_q),
      .rd_en  (link_read),
      .rd_addr(link_addr[PAGE_ADDR_W-1:0]),
      .rd_data(link_rdata)
  );

  // BUFFER WRITE STAGE
  // The buffer is written from registers a cycle after the writer decides, so
  // the context lookup stays off the macro pins. A reader access to the bank
  // written in that cycle waits. This stage runs on the system reset like the
  // completion stage, so a word accepted before a datapath reset still lands.
  // Each bank's address is chosen a cycle ahead, between the word being
  // written and the reader's next address, and held in a register of its own,
  // because the macro pins of a bank are too heavy a load behind a select.
  logic [BANKS-1:0] bank_write_q;
  logic buffer_write_q;
  logic [BANK_W-1:0] write_bank_q;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr_q;
  logic [AXIS_W-1:0] write_data_q;
  logic [BANK_W-1:0] write_bank;
  logic [BANK_ADDR_W-1:0] write_addr;
  logic [AXIS_W-1:0] write_word;

  assign write_bank = writer_store_write.word[BANK_W-1:0];
  assign write_addr = {
    writer_store_write.page[PAGE_ADDR_W-1:0], writer_store_write.word[WORD_W-1:BANK_W]
  };

  // Each LLR is sign-extended into its byte.
  always_comb begin
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      write_word[8*i+:8] = unsigned'(8'(signed'(lanes_store_data[i])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write_q   <= '0;
      buffer_write_q <= 1'b0;
      write_bank_q   <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_write_q[bank] <= writer_store_write.write && (write_bank == BANK_W'(unsigned'(bank)));
      end
      buffer_write_q <= writer_store_write.write;
      if (writer_store_write.valid) begin
        write_bank_q <= write_bank;
      end
    end
  end

  // The lanes' data flops have no reset, and the writer's valid is already gated by the hold bit.
  always_ff @(posedge clk) begin
    if (writer_store_write.valid) begin
      write_data_q <= write_word;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (writer_store_write.write && (write_bank == BANK_W'(unsigned'(bank)))) begin
        bank_addr_q[bank] <= write_addr;
      end else begin
        bank_addr_q[bank] <= reader_addr_next[PAGE_ADDR_W+WORD_W-1:BANK_W];
      end
    end
  end

  // The reader's hold has its own registers, away from the macro pins' loads.
  assign reader_hold = buffer_write_q && (write_bank_q == reader_addr[BANK_W-1:0]);

  // BUFFER BANKS
  logic [BANKS-1:0][AXIS_W-1:0] bank_rdata;
  logic [BANK_W-1:0] read_bank_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_read;

    assign bank_read = reader_read && (reader_addr[BANK_W-1:0] == BANK_W'(unsigned'(bank)));

    jh_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(AXIS_W)
    ) u_bank (
        .clk   (clk),
        .enable(bank_write_q[bank] || bank_read),
        .write (bank_write_q[bank]),
        .addr  (bank_addr_q[bank]),
        .wdata (write_data_q),
        .rdata (bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= '0;
    end else if (reader_read) begin
      read_bank_q <= reader_addr[BANK_W-1:0];
    end
  end

  assign reader_rdata = bank_rdata[read_bank_q];

endmodule
