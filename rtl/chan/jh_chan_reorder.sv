// Bin order buffer: a frame is written as bins k0 + 8 k1 and read out four consecutive bins per cycle.
module jh_chan_reorder
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              combine_valid,
    input logic         [               2:0] combine_index,
    input logic         [   BIN_FRAME_W-1:0] combine_frame,
    input jh_bin_cplx_t [BINS_PER_CYCLE-1:0] combine_bins,

    output logic                                chan_select_valid,
    output jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_select_bins
);

  localparam int GROUPS = NUM_BINS / BINS_PER_CYCLE;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  // DOUBLE BUFFER
  // One half takes the frame being formed while the other is read, so both run at full rate.
  jh_bin_cplx_t [1:0][NUM_BINS-1:0] buffer_q;
  logic write_half_q;
  logic read_half_q;
  logic frame_end;

  assign frame_end = combine_valid && (combine_index == LAST_GROUP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_half_q <= 1'b0;
    end else if (frame_end) begin
      write_half_q <= !write_half_q;
    end
  end

  always_ff @(posedge clk) begin
    if (combine_valid) begin
      for (int k1 = 0; k1 < BINS_PER_CYCLE; k1++) begin
        buffer_q[write_half_q][{2'(k1), combine_index}] <= combine_bins[k1];
      end
    end
  end

  // READ SEQUENCE
  logic read_active_q;
  logic [GROUP_W-1:0] read_group_q;
  logic [BIN_FRAME_W-1:0] read_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_group_q  <= '0;
    end else if (frame_end) begin
      read_active_q <= 1'b1;
      read_group_q  <= '0;
    end else if (read_active_q) begin
      read_active_q <= (read_group_q != LAST_GROUP);
      read_group_q  <= read_group_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_end) begin
      read_half_q  <= write_half_q;
      read_frame_q <= combine_frame;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_select_valid <= 1'b0;
    end else begin
      chan_select_valid <= read_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_active_q) begin
      for (int lane = 0; lane < BINS_PER_CYCLE; lane++) begin
        chan_select_bins[lane].frame <= read_frame_q;
        chan_select_bins[lane].bin   <= {read_group_q, 2'(lane)};
        chan_select_bins[lane].data  <= buffer_q[read_half_q][{read_group_q, 2'(lane)}];
      end
    end
  end

endmodule
