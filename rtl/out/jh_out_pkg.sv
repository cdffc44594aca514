// Types shared by the parts of the soft-bit buffer.
package jh_out_pkg;
  import jh_pkg::*;

  localparam int PAGE_W = 10;
  localparam int WORD_W = 6;  // word within a page
  localparam int USED_W = 5;  // pages of one burst, up to 16
  localparam int FREE_W = PAGE_W + 1;
  localparam int BEAT_COUNT_W = 5;  // LLRs in one word, up to 16

  // Plan fields of a burst kept from its arm command.
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    logic [BIN_IDX_W-1:0] bin;
    jh_rate_e rate;
    jh_mod_e modulation;
    logic [LEN_W-1:0] length;
    logic [PLAN_TICK_W-1:0] tick;
  } out_plan_t;

  // A burst whose soft bits are all written, or dropped, waiting to leave.
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] index;
    logic [CTX_W-1:0] ctx;
    logic [BIN_IDX_W-1:0] bin;
    jh_rate_e rate;
    jh_mod_e modulation;
    logic [LEN_W-1:0] length;
    logic [PLAN_TICK_W-1:0] tick;
    logic [PAGE_W-1:0] head;
    logic [USED_W-1:0] used;
    logic [LLR_COUNT_W-1:0] llr_count;
    logic dropped;
  } out_done_t;

  // Word offered to the writer by the lane arbiter, without its LLRs.
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [BEAT_COUNT_W-1:0] count;
    logic last;
  } out_beat_t;

  // Reservation result of an arm, a cycle after the command.
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [USED_W-1:0] need;
    logic ok;
  } out_grant_t;

  // Reserved pages that go back to the free count.
  typedef struct packed {
    logic [NUM_PIPES-1:0][USED_W-1:0] miss;
    logic [USED_W-1:0] done;  // left over when a burst completes
    logic [USED_W-1:0] sweep;  // left over when the sweep closes a burst
  } out_return_t;

  // Writer's decision for the word at its first stage.
  typedef struct packed {
    logic valid;
    logic write;
    logic take;  // pops a page from the pool
    logic link;  // links the taken page behind the last one
    logic [PAGE_W-1:0] page;
    logic [PAGE_W-1:0] last_page;
    logic [WORD_W-1:0] word;
  } out_write_t;

  // Burst fields of a done entry, without the plan fields.
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [PAGE_W-1:0] head;
    logic [USED_W-1:0] used;
    logic [LLR_COUNT_W-1:0] llr_count;
    logic dropped;
  } out_burst_t;

endpackage
