// Assertions on the channelizer ports and its frame schedule.
module jh_chan_checker
  import jh_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                front_chan_valid,
    input logic           [        TICK_W-1:0] front_chan_tick,
    input logic                                chan_select_valid,
    input jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_select_bins,
    input logic           [BINS_PER_CYCLE-1:0] branch_done,
    input logic           [BINS_PER_CYCLE-1:0] fft8_done
);

  localparam logic [BIN_IDX_W-1:0] LAST_GROUP_BIN = BIN_IDX_W'(NUM_BINS - BINS_PER_CYCLE);
  localparam logic [BIN_IDX_W-1:0] GROUP_STEP = BIN_IDX_W'(BINS_PER_CYCLE);
  localparam logic [TICK_W-1:0] TICK_STEP = TICK_W'(TICKS_PER_CYCLE);

  // INPUT
  property p_tick_steps;
    @(posedge clk) disable iff (!rst_n) front_chan_valid && $past(
        front_chan_valid
    ) |-> front_chan_tick == $past(
        front_chan_tick
    ) + TICK_STEP;
  endproperty
  a_tick_steps :
  assert property (p_tick_steps);

  // LANES IN STEP
  a_branch_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) branch_done == '0 || branch_done == '1);
  a_fft8_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) fft8_done == '0 || fft8_done == '1);

  // OUTPUT ORDER
  for (genvar lane = 0; lane < BINS_PER_CYCLE; lane++) begin : g_lane
    a_lane_bin :
    assert property (@(posedge clk) disable iff (!rst_n)
        chan_select_valid |-> chan_select_bins[lane].bin == chan_select_bins[0].bin + $unsigned(
        BIN_IDX_W'(lane)
    ) && chan_select_bins[lane].frame == chan_select_bins[0].frame);
  end

  property p_frame_continues;
    @(posedge clk) disable iff (!rst_n)
    chan_select_valid && chan_select_bins[0].bin != LAST_GROUP_BIN |=> chan_select_valid
        && chan_select_bins[0].bin == $past(
        chan_select_bins[0].bin
    ) + GROUP_STEP && chan_select_bins[0].frame == $past(
        chan_select_bins[0].frame
    );
  endproperty
  a_frame_continues :
  assert property (p_frame_continues);

  property p_frame_starts;
    @(posedge clk) disable iff (!rst_n) chan_select_valid && !$past(
        chan_select_valid
    ) |-> chan_select_bins[0].bin == '0;
  endproperty
  a_frame_starts :
  assert property (p_frame_starts);

  property p_frame_number;
    @(posedge clk) disable iff (!rst_n)
    chan_select_valid && chan_select_bins[0].bin == LAST_GROUP_BIN ##1 chan_select_valid
        |-> chan_select_bins[0].frame == $past(
        chan_select_bins[0].frame
    ) + 1'b1;
  endproperty
  a_frame_number :
  assert property (p_frame_number);

endmodule

bind jh_chan jh_chan_checker u_jh_chan_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .front_chan_valid (front_chan_valid),
    .front_chan_tick  (front_chan_pair.tick),
    .chan_select_valid(chan_select_valid),
    .chan_select_bins (chan_select_bins),
    .branch_done      (branch_done),
    .fft8_done        (fft8_done)
);
