// Types shared by the soft-bit buffer's writer and reader.
package jh_out_pkg;
  import jh_pkg::*;

  localparam int PAGE_W = 10;
  localparam int WORD_W = 6;  // word within a page
  localparam int USED_W = 5;  // pages of one burst, up to 16
  localparam int FREE_W = PAGE_W + 1;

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

endpackage
