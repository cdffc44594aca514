// Free list room and bank access rules of the soft-bit storage, bound to jh_out_store.
// The checker samples the reset in disable clauses, which the lint reads as
// synchronous use of an asynchronous net.
/* verilator lint_off SYNCASYNCNET */
module jh_out_store_checker
  import jh_pkg::*;
  import jh_out_pkg::*;
#(
    parameter  int NUM_PAGES   = OUT_PAGES,
    localparam int BANK_ADDR_W = $clog2(NUM_PAGES * OUT_PAGE_WORDS / 4)
) (
    input logic clk,
    input logic rst_n,
    input logic page_free,
    input logic free_list_full,
    input logic [3:0] bank_write_q,
    input logic [3:0][BANK_ADDR_W-1:0] bank_addr_q,
    input logic reader_read,
    // Only the bits that address the buffer are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PAGE_W+WORD_W-1:0] reader_addr
    /* verilator lint_on UNUSEDSIGNAL */
);

  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) page_free |-> !free_list_full);

  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_read |-> !bank_write_q[reader_addr[1:0]]);

  // The bank address register was loaded from the reader's next address.
  a_bank_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_read |-> bank_addr_q[reader_addr[1:0]] == reader_addr[BANK_ADDR_W+1:2]);

endmodule

bind jh_out_store jh_out_store_checker #(.NUM_PAGES(NUM_PAGES)) u_jh_out_store_checker (.*);
