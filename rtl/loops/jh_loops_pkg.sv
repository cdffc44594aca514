// Fixed figures of the loops' matched filter.
package jh_loops_pkg;

  // POSITION UNITS
  // A wideband sample is 98,304 units, an output step 128,000 and a tau step 1,000, so every
  // output position lands on the grid exactly.
  localparam int MF_SAMPLE_UNITS = 98304;
  localparam int MF_STEP_UNITS = 128000;
  localparam int MF_FRAC_W = 17;
  localparam int MF_FRAC_STEP = MF_STEP_UNITS - MF_SAMPLE_UNITS;

  localparam int MF_WINDOW_LEAD = 16;  // newest window sample past an output's base sample
  localparam int MF_BUFFER_DEPTH = 4;  // filter outputs per context waiting for the engine

endpackage
