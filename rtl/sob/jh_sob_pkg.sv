// Widths, constants and records inside the start-of-burst search.
package jh_sob_pkg;
  import jh_pkg::*;

  // WINDOW
  localparam int WINDOW_LEN = 2 * PREAMBLE_LEN;  // samples, both phases
  localparam int NUM_SEGMENTS = 8;
  localparam int SEGMENT_LEN = PREAMBLE_LEN / NUM_SEGMENTS;
  localparam int EXP_MAX = 8;

  typedef struct packed {
    logic [SEL_EXP_W-1:0] exponent;
    logic signed [SOB_MANT_W-1:0] im;
    logic signed [SOB_MANT_W-1:0] re;
  } sob_stored_t;

  // ARITHMETIC WIDTHS
  localparam int X_W = 16;  // expanded window sample
  localparam int Y_W = X_W + 1;  // after the preamble sign
  localparam int TW_W = 16;  // twiddle, 1.0 = 2^TW_FRAC
  localparam int TW_FRAC = 14;
  // A window sample stays within 2^15 in magnitude and a twiddle's two parts add up to at most
  // sqrt(2), which bounds the sums below.
  localparam int PAIR_SUM_W = 32;  // two twiddled terms, below 2^31
  localparam int HYP_SUM_W = 34;  // eight twiddled terms, unrounded, below 2^33
  localparam int SEG_W = 20;  // segment sum, below 2^19
  localparam int CELL_SUM_W = 24;  // frequency cell
  localparam int CELL_MAG_W = 22;  // a cell part's magnitude, below 2^22
  localparam int ESTIMATE_W = CELL_MAG_W + 1;  // cell magnitude estimate
  localparam int POWER_W = 44;  // squared cell magnitude
  localparam int NUM_HYP = 3;
  localparam int CELLS_PER_HYP = 16;
  localparam int NUM_CELLS = NUM_HYP * CELLS_PER_HYP;
  localparam int CELL_POS_W = 6;
  localparam int ROT_W = 17;  // 1 / sqrt(2), 1.0 = 2^ROT_FRAC
  localparam int ROT_FRAC = 16;
  localparam int ROT_CONST = 46341;
  localparam int DFT_HALF = 11585;  // 1 / sqrt(2), 1.0 = 2^TW_FRAC

  typedef logic signed [X_W-1:0] sob_x_t;

  typedef struct packed {
    logic signed [CELL_SUM_W-1:0] im;
    logic signed [CELL_SUM_W-1:0] re;
  } sob_cell_t;

  typedef struct packed {
    logic signed [SEG_W-1:0] im;
    logic signed [SEG_W-1:0] re;
  } sob_seg_t;

  typedef sob_seg_t [1:0][NUM_HYP-1:0][NUM_SEGMENTS-1:0] sob_hyp_sums_t;  // [phase][h][segment]

  // STEP RECORD CARRIED ALONG THE PIPELINE
  localparam int TAG_W = 4;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SAMPLE_IDX_W-1:0] index;  // newest sample of the window
    logic last;
    logic [ENERGY_W-1:0] energy;
    logic [TAG_W-1:0] tag;  // entry of the acquisition sums in the delay buffer
  } sob_meta_t;

  typedef struct packed {
    jh_sum_cplx_t [7:0] seg_on;
    jh_sum_cplx_t [7:0] seg_mid;
  } sob_acq_pair_t;

  // SIXTEENTH-ROOT TWIDDLES
  function automatic logic signed [TW_W-1:0] twiddle_cos(int unsigned step);
    case (step % 16)
      0: return 16'sd16384;
      1, 15: return 16'sd15137;
      2, 14: return 16'sd11585;
      3, 13: return 16'sd6270;
      4, 12: return 16'sd0;
      5, 11: return -16'sd6270;
      6, 10: return -16'sd11585;
      7, 9: return -16'sd15137;
      default: return -16'sd16384;
    endcase
  endfunction

  function automatic logic signed [TW_W-1:0] twiddle_sin(int unsigned step);
    return twiddle_cos((step + 12) % 16);
  endfunction

endpackage
