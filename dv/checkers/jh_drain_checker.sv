// Per-unit latencies behind the drain time, measured for every context against their budget rows.
module jh_drain_checker
  import jh_pkg::*;
(
    input logic clk,
    input logic dp_rst_n,
    input logic dp_hold,

    input logic [TICK_W-1:0] plan_all_tick,
    input logic plan_all_arm_valid,
    input jh_arm_t plan_all_arm,
    input logic plan_all_release_valid,
    input logic [CTX_W-1:0] plan_all_release_ctx,
    input jh_cfg_sob_t sob_cfg_copy,

    input logic [NUM_PIPES-1:0] sob_all_outcome_valid,
    input jh_outcome_t [NUM_PIPES-1:0] sob_all_outcome,
    input logic [NUM_PIPES-1:0] select_hold_valid,
    input jh_wide_sample_t [NUM_PIPES-1:0] select_hold_sample,
    input logic [NUM_PIPES-1:0] hold_loops_valid,
    input jh_wide_sample_t [NUM_PIPES-1:0] hold_loops_sample,
    input logic [NUM_PIPES-1:0] loops_report_valid,
    input jh_loop_end_t [NUM_PIPES-1:0] loops_report_end,
    input logic [NUM_LANES-1:0] demap_out_valid,
    input jh_llr_group_t [NUM_LANES-1:0] demap_out_llr,
    input logic [NUM_LANES-1:0] demap_report_valid,
    input jh_demap_end_t [NUM_LANES-1:0] demap_report_end,
    input logic out_write_done,  // soft-bit writer's last write decision
    input logic [CTX_W-1:0] out_write_ctx
);

  // ROWS
  // Budgets of the drain-time table of the unit interfaces note, in hundredths of a cycle,
  // with d = 8 >> rate and S the max-search length in force at the arm.
  localparam int ROW_FEED = 0;  // close to the tick of the last wideband sample
  localparam int ROW_SELECT = 1;  // tick of a wideband sample to its delivery into the hold
  localparam int ROW_MF = 2;  // last sample into the hold to the filter's final read
  localparam int ROW_TAIL = 3;  // the filter's final read to the last report and soft-bit write
  localparam int ROW_TOTAL = 4;  // close to the last report and soft-bit write, against the drain
  localparam int NUM_ROWS = 5;

  // DRAIN_BASE and DRAIN_CREDIT of the specification, in ticks, by rate code
  localparam int SPEC_BASE[4] = '{5888, 3216, 1880, 1212};
  localparam int SPEC_CREDIT[4] = '{15145, 5772, 1086, -1257};

  function automatic longint budget(int row, int rate, int search);
    longint d;
    longint mf;
    d = longint'(8 >> rate);
    case (row)
      ROW_FEED:   return 26200 * d;
      ROW_SELECT: return 100 * (224 + 72 * (d - 1));
      ROW_MF: begin
        mf = 1042 * longint'(search) + 180000 - 117160 * d;
        return (mf > 0) ? mf : 0;
      end
      ROW_TAIL:   return 12000;
      default: begin
        mf = 21 * longint'(search) - longint'(SPEC_CREDIT[rate]);
        return 50 * (longint'(SPEC_BASE[rate]) + ((mf > 0) ? mf : 0));
      end
    endcase
  endfunction

  // Tick of wideband sample m in 1/768 tick: open + 16 d (m - phi), phi in 1/768 of a sample.
  function automatic longint sample_tick_768(logic [TICK_W-1:0] open_tick, int rate, int index);
    longint d;
    longint phi;
    d   = longint'(8 >> rate);
    phi = 48 * longint'(open_tick[3:0]) + ((rate == 3) ? 24 : 792);
    if (rate != 3) phi = phi / d;
    return 768 * longint'(open_tick) + 16 * d * (768 * longint'(index) - phi);
  endfunction

  // CONTEXT STATE
  logic [NUM_CTX-1:0] armed;
  logic [NUM_CTX-1:0] detected;
  int rate_of[NUM_CTX];
  int search_of[NUM_CTX];
  logic [TICK_W-1:0] open_of[NUM_CTX];
  logic [TICK_W-1:0] close_of[NUM_CTX];
  longint select_worst[NUM_CTX];  // 1/768 tick
  longint last_tick_768[NUM_CTX];  // tick the last wideband sample stands for
  longint hold_last_tick[NUM_CTX];  // timebase when the last sample was delivered
  longint mf_last_tick[NUM_CTX];  // timebase of the filter's final read
  longint tail_end_tick[NUM_CTX];
  logic [NUM_CTX-1:0] seen_hold_last;
  logic [NUM_CTX-1:0] seen_mf_read;
  logic [NUM_CTX-1:0] seen_loops_end;
  logic [NUM_CTX-1:0] seen_demap_last;
  logic [NUM_CTX-1:0] seen_demap_end;

  // Worst figure of every row at every rate, in 1/768 cycle, and the contexts measured.
  longint worst[4][NUM_ROWS];
  int worst_search[4][NUM_ROWS];
  int measured[4];
  int detections[4];
  int errors;

  initial begin
    for (int r = 0; r < 4; r++) begin
      measured[r]   = 0;
      detections[r] = 0;
      for (int k = 0; k < NUM_ROWS; k++) begin
        worst[r][k] = -(longint'(1) << 60);
        worst_search[r][k] = 0;
      end
    end
    errors = 0;
  end

  function automatic string row_name(int row);
    case (row)
      ROW_FEED: return "feed past the close";
      ROW_SELECT: return "select and the hold buffer";
      ROW_MF: return "matched filter behind real time";
      ROW_TAIL: return "tail";
      default: return "close to the end, the drain";
    endcase
  endfunction

  // A figure in 1/768 cycle against its row; the worst of each rate is kept for the summary.
  function automatic void judge(int ctx, int row, longint figure_768);
    int rate;
    longint limit_768;
    rate = rate_of[ctx];
    limit_768 = budget(row, rate, search_of[ctx]) * 768 / 100;
    if (figure_768 > worst[rate][row]) begin
      worst[rate][row] = figure_768;
      worst_search[rate][row] = search_of[ctx];
    end
    if (figure_768 > limit_768) begin
      errors++;
      $error("context %0d at rate code %0d, S %0d: %s took %.2f cycles against its budget of %.2f",
             ctx, rate, search_of[ctx], row_name(row), real'(figure_768) / 768.0,
             real'(limit_768) / 768.0);
    end
  endfunction

  // Everything of a detected context must have happened by its release.
  function automatic void finish(int ctx);
    int rate;
    longint end_tick;
    rate = rate_of[ctx];
    if (seen_hold_last[ctx])
      judge(ctx, ROW_FEED, (last_tick_768[ctx] - 768 * longint'(close_of[ctx])) / 2);
    if (select_worst[ctx] > -(longint'(1) << 59)) judge(ctx, ROW_SELECT, select_worst[ctx] / 2);
    if (!detected[ctx]) return;
    detections[rate]++;
    if (!(seen_hold_last[ctx] && seen_mf_read[ctx] && seen_loops_end[ctx] && seen_demap_last[ctx] &&
          seen_demap_end[ctx])) begin
      errors++;
      $error("context %0d released early: hold %0b, filter %0b, loops %0b, demapper %0b %0b", ctx,
             seen_hold_last[ctx], seen_mf_read[ctx], seen_loops_end[ctx], seen_demap_last[ctx],
             seen_demap_end[ctx]);
      return;
    end
    measured[rate]++;
    judge(ctx, ROW_MF, 768 * (mf_last_tick[ctx] - hold_last_tick[ctx]) / 2);
    end_tick = (tail_end_tick[ctx] > mf_last_tick[ctx]) ? tail_end_tick[ctx] : mf_last_tick[ctx];
    judge(ctx, ROW_TAIL, 768 * (end_tick - mf_last_tick[ctx]) / 2);
    judge(ctx, ROW_TOTAL, 768 * (end_tick - longint'(close_of[ctx])) / 2);
  endfunction

  function automatic void later_end(int ctx, longint now);
    if (now > tail_end_tick[ctx]) tail_end_tick[ctx] = now;
  endfunction

  // EVENTS
  // The summary figures start in an initial block and are kept across a datapath reset, so this
  // is a plain always block, because always_ff must be the only writer of its variables.
  always @(posedge clk or negedge dp_rst_n) begin
    longint now;
    longint late_768;
    int ctx;
    // The cycle under the hold bit before the clear counts as reset, as it does in the writer.
    if (!dp_rst_n || dp_hold) begin
      armed <= '0;
      detected <= '0;
    end else begin
      now = longint'(plan_all_tick);

      if (plan_all_release_valid && armed[plan_all_release_ctx]) begin
        finish(int'(plan_all_release_ctx));
        armed[plan_all_release_ctx] <= 1'b0;
      end

      if (plan_all_arm_valid) begin
        ctx = int'(plan_all_arm.ctx);
        armed[ctx] <= 1'b1;
        detected[ctx] <= 1'b0;
        rate_of[ctx] = int'(plan_all_arm.entry.rate);
        search_of[ctx] = int'(sob_cfg_copy.search_steps);
        open_of[ctx] = plan_all_arm.open_tick;
        close_of[ctx] = plan_all_arm.close_tick;
        select_worst[ctx] = -(longint'(1) << 60);
        tail_end_tick[ctx] = 0;
        seen_hold_last[ctx] = 1'b0;
        seen_mf_read[ctx] = 1'b0;
        seen_loops_end[ctx] = 1'b0;
        seen_demap_last[ctx] = 1'b0;
        seen_demap_end[ctx] = 1'b0;
      end

      for (int p = 0; p < NUM_PIPES; p++) begin
        if (sob_all_outcome_valid[p] && sob_all_outcome[p].detected)
          detected[sob_all_outcome[p].ctx] <= 1'b1;

        if (select_hold_valid[p]) begin
          ctx = int'(select_hold_sample[p].ctx);
          late_768 = 768 * now -
              sample_tick_768(open_of[ctx], rate_of[ctx], int'(select_hold_sample[p].index));
          if (late_768 > select_worst[ctx]) select_worst[ctx] = late_768;
          if (select_hold_sample[p].last) begin
            seen_hold_last[ctx] = 1'b1;
            hold_last_tick[ctx] = now;
            last_tick_768[ctx] =
                sample_tick_768(open_of[ctx], rate_of[ctx], int'(select_hold_sample[p].index));
          end
        end

        // The filter stops after the final window's sample, which comes before the one flagged
        // last, so its final read may even precede that sample's delivery.
        if (hold_loops_valid[p]) begin
          ctx = int'(hold_loops_sample[p].ctx);
          seen_mf_read[ctx] = 1'b1;
          mf_last_tick[ctx] = now;
        end

        if (loops_report_valid[p]) begin
          ctx = int'(loops_report_end[p].ctx);
          seen_loops_end[ctx] = 1'b1;
          later_end(ctx, now);
        end
      end

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (demap_out_valid[lane] && demap_out_llr[lane].last) begin
          ctx = int'(demap_out_llr[lane].ctx);
          seen_demap_last[ctx] = 1'b1;
          later_end(ctx, now);
        end
        if (demap_report_valid[lane]) begin
          ctx = int'(demap_report_end[lane].ctx);
          seen_demap_end[ctx] = 1'b1;
          later_end(ctx, now);
        end
      end

      // The bank write leaves its register one cycle after the decision.
      if (out_write_done) later_end(int'(out_write_ctx), now + 2);
    end
  end

  // SUMMARY
  final begin
    for (int r = 0; r < 4; r++) begin
      if (measured[r] == 0 && worst[r][ROW_SELECT] < 0) continue;
      $display("DRAIN rate code %0d: %0d detected contexts measured of %0d", r, measured[r],
               detections[r]);
      for (int k = 0; k < NUM_ROWS; k++) begin
        if (worst[r][k] < -(longint'(1) << 59)) continue;
        $display("DRAIN rate code %0d %-32s worst %9.2f cycles, budget %8.2f at S %0d", r,
                 row_name(k), real'(worst[r][k]) / 768.0, real'(budget(k, r, worst_search[r][k]
                 )) / 100.0, worst_search[r][k]);
      end
    end
    if (errors != 0) $display("DRAIN %0d latencies over their budget", errors);
  end

endmodule
