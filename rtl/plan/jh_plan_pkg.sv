// Plan entry as the walk reads it from a bank.
package jh_plan_pkg;
  import jh_pkg::*;

  localparam int DUR_W = 21;  // ticks of the longest burst, 1,365,334

  typedef struct packed {
    logic [BIN_IDX_W-1:0] bin;
    jh_mod_e modulation;
    jh_rate_e rate;
    logic [LEN_W-1:0] length;
    logic [DUR_W-1:0] duration;  // ceil(N x 125 D / 3) ticks
  } fields_t;

  typedef struct packed {
    logic [PLAN_TICK_W-1:0] tick;
    logic signed [OFFSET_W-1:0] offset;
    fields_t fields;
  } walk_entry_t;

  // Entries of one frame reported as frame ended, all due at one tick
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [PLAN_IDX_W-1:0] first;
    logic [PLAN_IDX_W-1:0] last;
    logic [TICK_W-1:0] due_tick;
  } plan_range_t;

endpackage
