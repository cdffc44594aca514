// Double-buffered bin frame store shared by the eight select pipes.
module jh_select_frame_buffer
  import jh_pkg::*;
#(
    parameter int PIPES = NUM_PIPES
) (
    input logic clk,
    input logic rst_n,

    input logic                                chan_select_valid,
    input jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_select_bins,

    output logic                   buffer_pipe_read_valid,
    output logic [     SLOT_W-1:0] buffer_pipe_read_slot,
    output logic [FRAME_NUM_W-1:0] buffer_pipe_read_frame,

    input  logic         [PIPES-1:0][BIN_IDX_W-1:0] pipe_buffer_bin,
    output jh_bin_cplx_t [PIPES-1:0]                buffer_pipe_sample
);

  localparam int GROUP_W = BIN_IDX_W - 2;
  localparam logic [GROUP_W-1:0] LastGroup = GROUP_W'(BIN_FRAME_CYCLES - 1);
  localparam logic [SLOT_W-1:0] LastSlot = SLOT_W'(SLOTS_PER_PIPE - 1);

  jh_bin_cplx_t [1:0][NUM_BINS-1:0] bins_q;
  logic [1:0][FRAME_NUM_W-1:0] frame_q;
  logic write_half_q;
  logic read_half_q;
  logic read_active_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic [GROUP_W-1:0] write_group;
  logic frame_done;

  assign write_group = chan_select_bins[0].bin[BIN_IDX_W-1:2];
  assign frame_done  = chan_select_valid && (write_group == LastGroup);

  // WRITE SIDE
  always_ff @(posedge clk) begin
    if (chan_select_valid) begin
      for (int i = 0; i < BINS_PER_CYCLE; i++) begin
        bins_q[write_half_q][{write_group, 2'(i)}] <= chan_select_bins[i].data;
      end
      if (write_group == '0) begin
        frame_q[write_half_q] <= chan_select_bins[0].frame[FRAME_NUM_W-1:0];
      end
    end
  end

  // READ SCHEDULE
  // A completed frame is read in the next eight cycles while the other half fills.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_half_q  <= 1'b0;
      read_half_q   <= 1'b0;
      read_active_q <= 1'b0;
      read_slot_q   <= '0;
    end else begin
      if (frame_done) begin
        write_half_q  <= !write_half_q;
        read_half_q   <= write_half_q;
        read_active_q <= 1'b1;
        read_slot_q   <= '0;
      end else if (read_active_q) begin
        read_active_q <= (read_slot_q != LastSlot);
        read_slot_q   <= read_slot_q + 1'b1;
      end
    end
  end

  assign buffer_pipe_read_valid = read_active_q;
  assign buffer_pipe_read_slot  = read_slot_q;
  assign buffer_pipe_read_frame = frame_q[read_half_q];

  // READ PORTS
  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (read_active_q) begin
        buffer_pipe_sample[p] <= bins_q[read_half_q][pipe_buffer_bin[p]];
      end
    end
  end

endmodule
