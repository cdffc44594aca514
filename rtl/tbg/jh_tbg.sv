// Test burst generator: builds a burst, adds it into one bin of the bin frame and checks its bits.
module jh_tbg
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dp_hold,

    input  logic           host_tbg_start,
    input  logic           host_tbg_clear,
    input  logic           host_tbg_abort,
    input  jh_tbg_burst_t  host_tbg_burst,
    output jh_tbg_status_t tbg_host_status,

    input  logic                                chan_tbg_valid,
    input  jh_bin_sample_t [BINS_PER_CYCLE-1:0] chan_tbg_bins,
    output logic                                tbg_select_valid,
    output jh_bin_sample_t [BINS_PER_CYCLE-1:0] tbg_select_bins,

    input logic                plan_all_arm_valid,
    input jh_arm_t             plan_all_arm,
    input logic                plan_all_release_valid,
    input logic    [CTX_W-1:0] plan_all_release_ctx,

    input logic          [NUM_LANES-1:0] demap_all_valid,
    input jh_llr_group_t [NUM_LANES-1:0] demap_all_llr
);

  localparam int BIN_MAX = (1 << (BIN_W - 1)) - 1;

  // BURST STATE
  logic running_q;
  logic added_q;  // first sample added
  logic sent_q;
  logic stopped_q;
  logic stop;
  logic late;
  logic late_q;
  logic [BINS_PER_CYCLE-1:0] hit;
  logic chan_valid;
  logic [NUM_LANES-1:0] demap_valid;

  logic symbols_valid;
  logic symbols_preamble;
  logic [MAX_BITS_PER_SYM-1:0] symbols_bits;
  logic symbols_advance;
  logic shaper_valid;
  logic [BIN_FRAME_W-1:0] shaper_frame;
  logic shaper_last;
  jh_bin_cplx_t shaper_data;
  logic shaper_pop;

  // DATAPATH INPUTS
  // The bin frame and the soft bits come from flops on the datapath reset, so their valids are
  // gated by the hold bit before any capture here. Their other fields are read only under them.
  assign chan_valid = chan_tbg_valid && !dp_hold;
  assign demap_valid = dp_hold ? '0 : demap_all_valid;

  // A burst stops on ABORT, under the datapath reset, or when its next frame has passed.
  assign stop = running_q && (host_tbg_abort || dp_hold || late_q);

  // A passed frame is acted on one cycle later, which cannot add a sample because the burst's
  // bin comes round only once in eight cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
    end else begin
      late_q <= late && running_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      added_q   <= 1'b0;
      sent_q    <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      if (host_tbg_clear) begin
        sent_q    <= 1'b0;
        stopped_q <= 1'b0;
      end
      if (host_tbg_start) begin
        running_q <= 1'b1;
        added_q   <= 1'b0;
      end else if (stop) begin
        running_q <= 1'b0;
        stopped_q <= 1'b1;
      end else if (shaper_pop) begin
        added_q <= 1'b1;
        if (shaper_last) begin
          running_q <= 1'b0;
          sent_q    <= 1'b1;
        end
      end
    end
  end

  // SYMBOLS AND SHAPING
  jh_tbg_symbols u_symbols (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tbg_symbols_load    (host_tbg_start),
      .tbg_symbols_burst   (host_tbg_burst),
      .tbg_symbols_advance (symbols_advance),
      .symbols_tbg_valid   (symbols_valid),
      .symbols_tbg_preamble(symbols_preamble),
      .symbols_tbg_bits    (symbols_bits)
  );

  jh_tbg_shaper u_shaper (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tbg_shaper_start       (host_tbg_start),
      .tbg_shaper_stop        (stop),
      .tbg_shaper_burst       (host_tbg_burst),
      .symbols_shaper_valid   (symbols_valid),
      .symbols_shaper_preamble(symbols_preamble),
      .symbols_shaper_bits    (symbols_bits),
      .shaper_symbols_advance (symbols_advance),
      .shaper_tbg_valid       (shaper_valid),
      .shaper_tbg_frame       (shaper_frame),
      .shaper_tbg_last        (shaper_last),
      .shaper_tbg_data        (shaper_data),
      .tbg_shaper_pop         (shaper_pop)
  );

  // BIN FRAME ADDER
  // The sum is formed without a register, so the bin frame keeps the channelizer's timing.
  logic [BIN_FRAME_W-1:0] frames_ahead;
  logic bin_present;

  function automatic logic signed [BIN_W-1:0] add_saturate(input logic signed [BIN_W-1:0] a,
                                                           input logic signed [BIN_W-1:0] b);
    logic signed [BIN_W:0] sum;
    sum = $signed({a[BIN_W-1], a}) + $signed({b[BIN_W-1], b});
    if (sum > (BIN_W + 1)'(BIN_MAX)) begin
      return BIN_W'(BIN_MAX);
    end else if (sum < -(BIN_W + 1)'(BIN_MAX + 1)) begin
      return BIN_W'(-(BIN_MAX + 1));
    end
    return BIN_W'(sum);
  endfunction

  assign frames_ahead = chan_tbg_bins[0].frame - shaper_frame;

  always_comb begin
    bin_present = 1'b0;
    for (int lane = 0; lane < BINS_PER_CYCLE; lane++) begin
      bin_present = bin_present || (chan_tbg_bins[lane].bin == host_tbg_burst.bin);
    end
  end

  assign late = chan_valid && shaper_valid && bin_present && (frames_ahead != '0)
      && !frames_ahead[BIN_FRAME_W-1];

  always_comb begin
    tbg_select_valid = chan_tbg_valid;
    tbg_select_bins  = chan_tbg_bins;
    for (int lane = 0; lane < BINS_PER_CYCLE; lane++) begin
      hit[lane] = running_q && !host_tbg_abort && chan_valid && shaper_valid
          && (chan_tbg_bins[lane].bin == host_tbg_burst.bin) && (frames_ahead == '0);
      if (hit[lane]) begin
        tbg_select_bins[lane].data.re = add_saturate(chan_tbg_bins[lane].data.re, shaper_data.re);
        tbg_select_bins[lane].data.im = add_saturate(chan_tbg_bins[lane].data.im, shaper_data.im);
      end
    end
  end

  assign shaper_pop = |hit;

  // BIT-ERROR CHECKER
  jh_tbg_ber u_ber (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tbg_ber_start         (host_tbg_start),
      .tbg_ber_clear         (host_tbg_clear),
      .tbg_ber_abort         (host_tbg_abort),
      .tbg_ber_burst         (host_tbg_burst),
      .plan_all_arm_valid    (plan_all_arm_valid),
      .plan_all_arm          (plan_all_arm),
      .plan_all_release_valid(plan_all_release_valid),
      .plan_all_release_ctx  (plan_all_release_ctx),
      .demap_all_valid       (demap_valid),
      .demap_all_llr         (demap_all_llr),
      .chan_ber_valid        (chan_valid),
      .chan_ber_frame        (chan_tbg_bins[0].frame),
      .ber_tbg_checking      (tbg_host_status.checking),
      .ber_tbg_checked       (tbg_host_status.checked),
      .ber_tbg_no_context    (tbg_host_status.no_context),
      .ber_tbg_ctx           (tbg_host_status.check_ctx),
      .ber_tbg_bits          (tbg_host_status.bits),
      .ber_tbg_errors        (tbg_host_status.errors)
  );

  assign tbg_host_status.armed   = running_q && !added_q;
  assign tbg_host_status.sending = running_q && added_q;
  assign tbg_host_status.sent    = sent_q;
  assign tbg_host_status.stopped = stopped_q;

endmodule
