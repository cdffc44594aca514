// Context layout and fixed figures of the burst selector.
package jh_select_pkg;

  import jh_pkg::*;

  localparam int HB_STAGES = 3;
  localparam int HB_TAPS = 15;
  localparam int HB_LINE = HB_TAPS - 1;  // stored samples, the newest comes from the pending slot
  localparam int RRC_TAPS = 32;
  localparam int RRC_LINE = RRC_TAPS - 1;
  localparam int SAMPLE_W = 2 * BIN_W;
  localparam int LINE_WORD_W = (HB_STAGES * HB_LINE + RRC_LINE) * SAMPLE_W;

  // POSITION UNITS
  // A decimated sample is 768 units at every rate and an output step is 1000 units, so the
  // 125/96 step and every open tick land on the grid exactly.
  localparam int POS_SAMPLE = 768;
  localparam int POS_STEP = 1000;
  localparam int FRAC_W = 10;
  localparam int WAIT_W = 6;
  localparam int REMAIN_W = 25;  // 1/6 tick, up to the longest aperture
  localparam int KEY_W = 24;  // tick bits 24:1 for the aperture flags
  // A context starts HISTORY_FRAMES[rate] frames before the frame of its open tick, so that
  // output 0 has full filter history, but no earlier than START_MARGIN_FRAMES before the frame
  // of its arm cycle. A lead cut by the arm is rounded down to a multiple of D.
  localparam int HISTORY_FRAMES[4] = '{160, 68, 24, 3};
  // The plan's lookahead of each rate is this history and the arming margin.
  localparam bit LEADS_MATCH = (ARM_LEAD_2M == 16 * HISTORY_FRAMES[0] + 2 * ARM_MARGIN) &&
      (ARM_LEAD_4M == 16 * HISTORY_FRAMES[1] + 2 * ARM_MARGIN) &&
      (ARM_LEAD_8M == 16 * HISTORY_FRAMES[2] + 2 * ARM_MARGIN) &&
      (ARM_LEAD_16M == 16 * HISTORY_FRAMES[3] + 2 * ARM_MARGIN);
  localparam int START_MARGIN_FRAMES = 2;
  // The wideband feed runs this many samples past the newest sample of the last RRC window.
  localparam int WIDE_TAIL = MF_HISTORY - RRC_TAPS / 2;
  localparam int TAIL_W = 3;

  typedef enum logic [1:0] {
    CTX_IDLE    = 2'd0,
    CTX_ARMED   = 2'd1,
    CTX_RUNNING = 2'd2,
    CTX_DONE    = 2'd3
  } ctx_state_e;

  typedef struct packed {
    ctx_state_e state;
    jh_rate_e rate;
    logic [BIN_IDX_W-1:0] bin;
    logic [OFFSET_W-1:0] offset;
    logic [FRAME_NUM_W-1:0] start_frame;
    logic [OFFSET_W-1:0] phase;
    logic [HB_STAGES:1] parity;  // odd input count per half-band stage
    logic [HB_STAGES:0] pending_valid;  // 0 is the mixer output, j the output of stage j
    logic [WAIT_W-1:0] wait_count;  // decimated samples until the next output
    logic [FRAC_W-1:0] frac;  // position of the next output inside its sample
    logic [SAMPLE_IDX_W-1:0] index;
    logic signed [REMAIN_W-1:0] remaining;  // close plus flush, minus time of the next output
    logic [SAMPLE_IDX_W:0] wide_index;  // wideband index of the next RRC input, negative before the open
    logic ending;  // last RRC output sent, wideband tail running
    logic [TAIL_W-1:0] tail_count;
  } ctx_t;

  typedef struct packed {
    jh_bin_cplx_t [RRC_LINE-1:0] rrc;
    jh_bin_cplx_t [HB_STAGES-1:0][HB_LINE-1:0] halfband;
  } line_word_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SAMPLE_IDX_W-1:0] index;
    logic last;
  } out_tag_t;

endpackage
