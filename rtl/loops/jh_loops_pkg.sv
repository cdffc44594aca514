// Fixed figures of the loops' matched filter.
package jh_loops_pkg;

  import jh_pkg::*;

  // POSITION UNITS
  // A wideband sample is 98,304 units, an output step 128,000 and a tau step 1,000, so every
  // output position lands on the grid exactly.
  localparam int MF_SAMPLE_UNITS = 98304;
  localparam int MF_STEP_UNITS = 128000;
  localparam int MF_FRAC_W = 17;
  localparam int MF_FRAC_STEP = MF_STEP_UNITS - MF_SAMPLE_UNITS;

  localparam int MF_WINDOW_LEAD = 16;  // newest window sample past an output's base sample
  localparam int MF_BUFFER_DEPTH = 4;  // filter outputs per context waiting for the engine

  // SAMPLE WIDTHS
  // The derotated samples and the filter outputs keep two bits below the wideband LSB, so
  // their rounding stays well under the wideband samples' own at 100 ADC steps.
  localparam int MF_FRAC = 2;
  localparam int MF_IN_W = BIN_W + MF_FRAC;
  localparam int MF_W = SEL_W + MF_FRAC;

  typedef struct packed {
    logic signed [MF_IN_W-1:0] im;
    logic signed [MF_IN_W-1:0] re;
  } mf_in_cplx_t;

  typedef struct packed {
    logic signed [MF_W-1:0] im;
    logic signed [MF_W-1:0] re;
  } mf_cplx_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SAMPLE_IDX_W-1:0] index;
    logic last;
    mf_cplx_t data;
  } mf_sample_t;

  // LOOP ENGINE
  localparam int unsigned ENGINE_STAGES = 12;  // issue pipeline of one loop engine
  localparam int ENGINE_COUNT_W = LEN_W + 1;
  localparam int ENGINE_LINE = 10;  // interpolator samples stored before the newest
  localparam int ENGINE_Y_W = 19;  // interpolator output, two fraction bits
  localparam int ENGINE_S_W = 18;  // normalized sample, three fraction bits
  // Eight bits below the interpolator phase keep the shifted loop terms unbiased.
  localparam int ENGINE_TAU_FRAC = 24;
  localparam int ENGINE_TAUS_W = 28;  // timing state in samples
  localparam int ENGINE_GM_W = 16;  // gain mantissa, 14 fraction bits
  localparam int ENGINE_EN_W = 24;
  localparam int ENGINE_ERR_W = 18;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ENGINE_COUNT_W-1:0] index;
    logic strobe;  // on-time sample
    logic update;  // loops run on this symbol
    logic first;
    logic last;
    logic pad;  // zero symbol after the feed has ended
    logic [1:0] stage;
    logic quad_close;  // first symbol after stage 0
    jh_mod_e modulation;
  } engine_tag_t;

  // A burst's loop settings, fixed at arming
  typedef struct packed {
    jh_mod_e modulation;
    logic [ENGINE_COUNT_W-1:0] stage1_symbol;  // first data symbol of stage 1
    logic [ENGINE_COUNT_W-1:0] stage2_symbol;
    jh_loop_gains_t gains;  // stage 0 shifts
  } engine_burst_t;

  typedef struct packed {
    logic signed [ENGINE_Y_W-1:0] im;
    logic signed [ENGINE_Y_W-1:0] re;
  } engine_y_t;

  typedef struct packed {
    logic signed [ENGINE_S_W-1:0] im;
    logic signed [ENGINE_S_W-1:0] re;
  } engine_s_t;

  typedef struct packed {
    logic signed [ENGINE_ERR_W-1:0] costas;  // carrier error, twice the detector output
    logic signed [ENGINE_ERR_W-1:0] quad;  // quadricorrelator error of stage 0 and its close
    logic signed [ENGINE_ERR_W-1:0] amplitude;  // gain error
    logic signed [ENGINE_EN_W-1:0] gardner;  // normalized Gardner error
  } engine_error_t;

endpackage
