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

endpackage
