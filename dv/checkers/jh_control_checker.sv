// Control properties of the block on its unit-boundary signals: records, contexts, packets, swap.
module jh_control_checker
  import jh_pkg::*;
#(
    parameter int STALE_CYCLES = 65536  // a due record may wait this long behind backpressure
) (
    input logic clk,
    input logic sys_rst_n,
    input logic frame_strobe,

    input logic             host_plan_win_valid,
    input jh_plan_win_req_t host_plan_win_req,
    input logic             plan_host_win_valid,
    input jh_plan_win_rsp_t plan_host_win_rsp,
    input jh_plan_status_t  plan_host_status,

    input logic plan_all_arm_valid,
    input jh_arm_t plan_all_arm,
    input logic plan_all_release_valid,
    input logic [CTX_W-1:0] plan_all_release_ctx,
    input logic plan_report_sched_valid,
    input jh_sched_t plan_report_sched,
    input logic [TICK_W-1:0] plan_all_tick,
    input logic host_all_dp_reset,
    input jh_cfg_sob_t sob_cfg_copy,
    input logic [NUM_CTX-1:0] out_ctx_active,  // soft-bit writer busy per context
    input jh_report_status_t report_host_status,

    input logic           [NUM_PIPES-1:0] sob_all_outcome_valid,
    input jh_outcome_t    [NUM_PIPES-1:0] sob_all_outcome,
    input logic                           acq_all_valid,
    input jh_acq_result_t                 acq_all_result,
    input logic           [NUM_PIPES-1:0] loops_report_valid,
    input jh_loop_end_t   [NUM_PIPES-1:0] loops_report_end,
    input logic           [NUM_LANES-1:0] demap_report_valid,
    input jh_demap_end_t  [NUM_LANES-1:0] demap_report_end,
    input logic                           out_report_valid,
    input jh_reserve_t                    out_report_reserve,

    input logic                   m_axis_rec_tvalid,
    input logic                   m_axis_rec_tready,
    input logic [     AXIS_W-1:0] m_axis_rec_tdata,
    input logic                   m_axis_rec_tlast,
    input logic                   m_axis_llr_tvalid,
    input logic                   m_axis_llr_tready,
    input logic [     AXIS_W-1:0] m_axis_llr_tdata,
    input logic [AXIS_KEEP_W-1:0] m_axis_llr_tkeep,
    input logic                   m_axis_llr_tlast,
    input logic                   m_axis_llr_tuser
);

  // Each flag is set in the cycle after the offending event and checked by a property below.
  logic sched_duplicate_q;
  logic record_unknown_q;
  logic record_out_of_order_q;
  logic record_stale_q;
  logic arm_of_held_q;
  logic arm_too_soon_q;
  logic release_of_free_q;
  logic event_on_free_q;
  logic event_twice_q;
  logic packet_interleaved_q;
  logic packet_incomplete_q;
  logic packet_tkeep_q;
  logic arm_wrong_bank_q;
  logic arm_out_of_order_q;
  logic frame_incomplete_q;
  logic release_wrong_q;
  logic record_before_release_q;
  logic out_busy_at_release_q;

  // RECORD BOOKKEEPING
  logic [TICK_W-1:0] due_of[int unsigned];
  int unsigned announced_at[int unsigned];
  logic [TICK_W-1:0] last_due;
  int unsigned last_key;
  bit have_last;
  bit overflowed;
  longint unsigned cycle;

  function automatic int unsigned entry_key(logic [FRAME_NUM_W-1:0] frame,
                                            logic [PLAN_IDX_W-1:0] index);
    return {4'b0, frame, index};
  endfunction

  function automatic bit key_after(logic [TICK_W-1:0] due_a, int unsigned key_a,
                                   logic [TICK_W-1:0] due_b, int unsigned key_b);
    logic [TICK_W-1:0] d;
    logic [FRAME_NUM_W-1:0] f;
    d = due_a - due_b;
    if (d != '0) return !d[TICK_W-1];
    f = key_a[27:12] - key_b[27:12];
    if (f != '0) return !f[FRAME_NUM_W-1];
    return key_a[11:0] > key_b[11:0];
  endfunction

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      sched_duplicate_q <= 1'b0;
      record_unknown_q <= 1'b0;
      record_out_of_order_q <= 1'b0;
      record_stale_q <= 1'b0;
      due_of.delete();
      announced_at.delete();
      have_last = 1'b0;
      overflowed = 1'b0;
      cycle = 0;
    end else begin
      sched_duplicate_q <= 1'b0;
      record_unknown_q <= 1'b0;
      record_out_of_order_q <= 1'b0;
      record_stale_q <= 1'b0;
      cycle++;
      if (report_host_status.overflow) begin
        overflowed = 1'b1;
      end
      if (plan_report_sched_valid) begin
        for (
            int i = int'(plan_report_sched.index); i <= int'(plan_report_sched.last_index); i++
        ) begin
          int unsigned k;
          k = entry_key(plan_report_sched.frame, PLAN_IDX_W'(i));
          if (due_of.exists(k)) begin
            sched_duplicate_q <= 1'b1;
          end
          due_of[k] = plan_report_sched.due_tick;
          announced_at[k] = 32'(cycle);
        end
      end
      if (m_axis_rec_tvalid && m_axis_rec_tready) begin
        jh_record_t  r;
        int unsigned k;
        r = m_axis_rec_tdata;
        k = entry_key(r.frame, r.index);
        if (!due_of.exists(k)) begin
          record_unknown_q <= 1'b1;
        end else begin
          if (have_last && !key_after(due_of[k], k, last_due, last_key)) begin
            record_out_of_order_q <= 1'b1;
          end
          have_last = 1'b1;
          last_due  = due_of[k];
          last_key  = k;
          due_of.delete(k);
          announced_at.delete(k);
        end
      end
      // Announced entries are at most a few frames old, so a periodic sweep is enough.
      if (!overflowed && (cycle % 4096) == 0) begin
        foreach (due_of[k]) begin
          if (32'(cycle) - announced_at[k] > 32'(STALE_CYCLES) + 32'(1 << 22)) begin
            record_stale_q <= 1'b1;
          end
        end
      end
    end
  end

  // CONTEXT OWNERSHIP, as every unit sees it
  logic [NUM_CTX-1:0] held;
  logic [NUM_CTX-1:0] released_last;
  logic [NUM_CTX-1:0] outcome_seen;
  logic [NUM_CTX-1:0] reserve_seen;

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      held = '0;
      released_last = '0;
      outcome_seen = '0;
      reserve_seen = '0;
      arm_of_held_q <= 1'b0;
      arm_too_soon_q <= 1'b0;
      release_of_free_q <= 1'b0;
      event_on_free_q <= 1'b0;
      event_twice_q <= 1'b0;
    end else begin
      logic on_free;
      logic twice;
      on_free = 1'b0;
      twice   = 1'b0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (sob_all_outcome_valid[p]) begin
          on_free |= !held[sob_all_outcome[p].ctx];
          twice |= outcome_seen[sob_all_outcome[p].ctx];
          outcome_seen[sob_all_outcome[p].ctx] = 1'b1;
        end
        if (loops_report_valid[p]) begin
          on_free |= !held[loops_report_end[p].ctx];
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (demap_report_valid[l]) begin
          on_free |= !held[demap_report_end[l].ctx];
        end
      end
      if (acq_all_valid) begin
        on_free |= !held[acq_all_result.ctx];
      end
      if (out_report_valid) begin
        on_free |= !held[out_report_reserve.ctx];
        twice |= reserve_seen[out_report_reserve.ctx];
        reserve_seen[out_report_reserve.ctx] = 1'b1;
      end
      event_on_free_q <= on_free;
      event_twice_q <= twice;
      arm_of_held_q <= plan_all_arm_valid && held[plan_all_arm.ctx];
      arm_too_soon_q <= plan_all_arm_valid && released_last[plan_all_arm.ctx];
      release_of_free_q <= plan_all_release_valid && !held[plan_all_release_ctx];
      released_last = '0;
      if (plan_all_release_valid) begin
        held[plan_all_release_ctx] = 1'b0;
        released_last[plan_all_release_ctx] = 1'b1;
      end
      if (plan_all_arm_valid) begin
        held[plan_all_arm.ctx] = 1'b1;
        outcome_seen[plan_all_arm.ctx] = 1'b0;
        reserve_seen[plan_all_arm.ctx] = 1'b0;
      end
    end
  end

  // RELEASE AT THE DRAIN TIME
  // In every cycle the lowest-numbered held context whose drain tick has come is released.
  logic [TICK_W-1:0] drain_of[NUM_CTX];
  int unsigned armed_key[NUM_CTX];
  logic [NUM_CTX-1:0] draining;
  logic [NUM_CTX-1:0] aborted;  // held during a datapath reset, closed later by the buffer's sweep
  bit released_key[int unsigned];
  bit armed_keys[int unsigned];  // an aborted record may also be an arm-stage reject

  function automatic logic [TICK_W-1:0] drain_ticks(input jh_rate_e rate, input logic [7:0] steps);
    int extra;
    extra = DRAIN_STEP * int'(steps) - int'($signed(DRAIN_CREDIT[rate]));
    return TICK_W'(int'(DRAIN_BASE[rate]) + ((extra > 0) ? extra : 0));
  endfunction

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      draining = '0;
      aborted  = '0;
      released_key.delete();
      armed_keys.delete();
      release_wrong_q <= 1'b0;
      record_before_release_q <= 1'b0;
      out_busy_at_release_q <= 1'b0;
    end else begin
      int expected;
      expected = -1;
      for (int c = NUM_CTX - 1; c >= 0; c--) begin
        logic [TICK_W-1:0] wait_ticks;
        wait_ticks = plan_all_tick - drain_of[c];
        if (draining[c] && !wait_ticks[TICK_W-1]) begin
          expected = c;
        end
      end
      release_wrong_q <= (expected < 0) ? plan_all_release_valid :
          !(plan_all_release_valid && int'(plan_all_release_ctx) == expected);
      if (host_all_dp_reset) begin
        aborted |= draining;
      end
      out_busy_at_release_q <= plan_all_release_valid && out_ctx_active[plan_all_release_ctx] &&
          !aborted[plan_all_release_ctx];
      record_before_release_q <= 1'b0;
      if (plan_all_release_valid) begin
        draining[plan_all_release_ctx] = 1'b0;
        released_key[armed_key[plan_all_release_ctx]] = 1'b1;
      end
      if (plan_all_arm_valid) begin
        draining[plan_all_arm.ctx] = 1'b1;
        aborted[plan_all_arm.ctx] = 1'b0;
        drain_of[plan_all_arm.ctx] = plan_all_arm.close_tick +
            drain_ticks(plan_all_arm.entry.rate, sob_cfg_copy.search_steps);
        armed_key[plan_all_arm.ctx] = entry_key(plan_all_arm.frame, plan_all_arm.index);
        armed_keys[armed_key[plan_all_arm.ctx]] = 1'b1;
      end
      if (m_axis_rec_tvalid && m_axis_rec_tready) begin
        jh_record_t r;
        r = m_axis_rec_tdata;
        if (r.status inside {STATUS_DETECTED, STATUS_MISSED} ||
            (r.status == STATUS_ABORTED && armed_keys.exists(entry_key(r.frame, r.index)))) begin
          int unsigned k;
          k = entry_key(r.frame, r.index);
          armed_keys.delete(k);
          if (!released_key.exists(k)) begin
            record_before_release_q <= 1'b1;
          end else begin
            released_key.delete(k);
          end
        end
      end
    end
  end

  // SOFT-BIT PACKETS
  bit in_packet;
  int beats_left;
  int last_bytes;

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      in_packet  = 1'b0;
      beats_left = 0;
      last_bytes = 0;
      packet_interleaved_q <= 1'b0;
      packet_incomplete_q <= 1'b0;
      packet_tkeep_q <= 1'b0;
    end else begin
      packet_interleaved_q <= 1'b0;
      packet_incomplete_q <= 1'b0;
      packet_tkeep_q <= 1'b0;
      if (m_axis_llr_tvalid && m_axis_llr_tready) begin
        if (m_axis_llr_tuser) begin
          jh_descriptor_t d;
          int expected;
          d = m_axis_llr_tdata;
          if (in_packet) begin
            packet_interleaved_q <= 1'b1;
          end
          case (d.modulation)
            MOD_QPSK:  expected = (int'(d.length) - PREAMBLE_LEN) * 2;
            MOD_8PSK:  expected = (int'(d.length) - PREAMBLE_LEN) * 3;
            MOD_16QAM: expected = (int'(d.length) - PREAMBLE_LEN) * 4;
            default:   expected = -1;
          endcase
          if (d.dropped ? (d.llr_count != '0) : (int'(d.llr_count) != expected)) begin
            packet_incomplete_q <= 1'b1;
          end
          beats_left = (int'(d.llr_count) + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
          last_bytes = int'(d.llr_count) % LLR_PER_BEAT;
          if (m_axis_llr_tlast != (beats_left == 0)) begin
            packet_incomplete_q <= 1'b1;
          end
          in_packet = beats_left != 0;
        end else begin
          if (!in_packet) begin
            packet_interleaved_q <= 1'b1;
          end else begin
            beats_left--;
            if (m_axis_llr_tlast != (beats_left == 0)) begin
              packet_incomplete_q <= 1'b1;
            end
            if (beats_left == 0 && last_bytes != 0) begin
              if (m_axis_llr_tkeep != AXIS_KEEP_W'((1 << last_bytes) - 1)) begin
                packet_tkeep_q <= 1'b1;
              end
            end else if (m_axis_llr_tkeep != '1) begin
              packet_tkeep_q <= 1'b1;
            end
            in_packet = beats_left != 0;
          end
        end
      end
    end
  end

  // PLAN BANKS AS THE HOST WROTE THEM
  logic [PLAN_TICK_W-1:0] bank_tick[2][PLAN_ENTRIES];
  logic [OFFSET_W-1:0] bank_offset[2][PLAN_ENTRIES];
  logic [AXIL_DATA_W-1:0] bank_word2[2][PLAN_ENTRIES];
  bit active;
  bit pending;
  bit frame_bank[int unsigned];
  int bank_count[2];
  bit bank_valid[2];
  int frame_entries[int unsigned];  // entries of each frame's bank
  int frame_announced[int unsigned];  // entries announced to the report so far
  // Arms of one rate leave in walk order, rates interleave by arm tick. Examined entries may
  // be armed after their bank has become the shadow again, so every frame keeps a copy of its
  // bank as it stood at its strobe.
  typedef struct {
    logic [PLAN_TICK_W-1:0] tick;
    logic [OFFSET_W-1:0] offset;
    logic [AXIL_DATA_W-1:0] word2;
  } entry_copy_t;
  entry_copy_t frame_copy[int unsigned][];
  int unsigned last_arm_key[4];
  bit have_arm[4];
  jh_plan_win_req_t req_pipe[2];
  logic [1:0] req_valid_pipe;
  logic strobe_q;
  logic [FRAME_NUM_W-1:0] frame_q;

  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      active  = 1'b0;
      pending = 1'b0;
      frame_bank.delete();
      bank_valid = '{1'b0, 1'b0};
      bank_count = '{0, 0};
      frame_entries.delete();
      frame_announced.delete();
      frame_incomplete_q <= 1'b0;
      have_arm = '{4{1'b0}};
      frame_copy.delete();
      req_valid_pipe <= '0;
      strobe_q <= 1'b0;
      frame_q <= '0;
      arm_wrong_bank_q <= 1'b0;
      arm_out_of_order_q <= 1'b0;
    end else begin
      jh_plan_win_req_t req;
      req_valid_pipe <= {req_valid_pipe[0], host_plan_win_valid};
      req_pipe[1] <= req_pipe[0];
      req_pipe[0] <= host_plan_win_req;
      strobe_q <= frame_strobe;
      frame_q <= plan_host_status.frame;
      arm_wrong_bank_q <= 1'b0;
      arm_out_of_order_q <= 1'b0;
      frame_incomplete_q <= 1'b0;

      // accepted requests, then a strobe accepted in the previous cycle
      req = req_pipe[1];
      if (req_valid_pipe[1] && plan_host_win_valid && !plan_host_win_rsp.error) begin
        if (req.commit) begin
          pending = 1'b1;
          bank_valid[!active] = 1'b1;
          bank_count[!active] = int'(req.wdata[PLAN_COUNT_W-1:0]);
        end else if (req.write) begin
          case (req.addr[1:0])
            2'd0: bank_tick[!active][req.addr[13:2]] = req.wdata;
            2'd1: bank_offset[!active][req.addr[13:2]] = req.wdata;
            2'd2: bank_word2[!active][req.addr[13:2]] = req.wdata;
            default: ;
          endcase
        end
      end
      if (strobe_q && (plan_host_status.frame != frame_q)) begin
        if (pending) begin
          active  = !active;
          pending = 1'b0;
        end
        frame_bank[32'(plan_host_status.frame)] = active;
        begin
          int unsigned f;
          f = 32'(plan_host_status.frame);
          frame_copy[f] = new[bank_valid[active] ? bank_count[active] : 0];
          for (int i = 0; i < frame_copy[f].size(); i++) begin
            frame_copy[f][i].tick = bank_tick[active][i];
            frame_copy[f][i].offset = bank_offset[active][i];
            frame_copy[f][i].word2 = bank_word2[active][i];
          end
          if (frame_copy.exists(32'(FRAME_NUM_W'(plan_host_status.frame - 4)))) begin
            frame_copy.delete(32'(FRAME_NUM_W'(plan_host_status.frame - 4)));
          end
        end
        frame_entries[32'(plan_host_status.frame)] = bank_valid[active] ? bank_count[active] : 0;
        frame_announced[32'(plan_host_status.frame)] = 0;
        // Every entry of a frame is announced before the third frame after it starts.
        begin
          int unsigned old_frame;
          old_frame = 32'(FRAME_NUM_W'(plan_host_status.frame - 3));
          if (frame_entries.exists(old_frame)) begin
            if (frame_announced[old_frame] != frame_entries[old_frame]) begin
              frame_incomplete_q <= 1'b1;
            end
            frame_entries.delete(old_frame);
            frame_announced.delete(old_frame);
          end
        end
      end
      if (plan_report_sched_valid && frame_announced.exists(32'(plan_report_sched.frame))) begin
        frame_announced[32'(plan_report_sched.frame)] +=
            int'(plan_report_sched.last_index) - int'(plan_report_sched.index) + 1;
      end

      if (plan_all_arm_valid) begin
        int unsigned k;
        logic [AXIL_DATA_W-1:0] w2;
        k = entry_key(plan_all_arm.frame, plan_all_arm.index);
        if (have_arm[plan_all_arm.entry.rate]) begin
          logic [FRAME_NUM_W-1:0] frame_step;
          frame_step = plan_all_arm.frame - last_arm_key[plan_all_arm.entry.rate][27:12];
          if (frame_step[FRAME_NUM_W-1] || (frame_step == '0 &&
              plan_all_arm.index <= last_arm_key[plan_all_arm.entry.rate][11:0])) begin
            arm_out_of_order_q <= 1'b1;
          end
        end
        have_arm[plan_all_arm.entry.rate] = 1'b1;
        last_arm_key[plan_all_arm.entry.rate] = k;
        if (!frame_copy.exists(32'(plan_all_arm.frame)) ||
            int'(plan_all_arm.index) >= frame_copy[32'(plan_all_arm.frame)].size()) begin
          arm_wrong_bank_q <= 1'b1;
        end else begin
          entry_copy_t c;
          c  = frame_copy[32'(plan_all_arm.frame)][plan_all_arm.index];
          w2 = c.word2;
          if (c.tick != plan_all_arm.entry.tick || c.offset != plan_all_arm.entry.offset ||
              w2[LEN_W-1:0] != plan_all_arm.entry.length ||
              w2[17:16] != plan_all_arm.entry.rate ||
              w2[21:20] != plan_all_arm.entry.modulation ||
              w2[28:24] != plan_all_arm.entry.bin) begin
            arm_wrong_bank_q <= 1'b1;
          end
        end
      end
    end
  end

  // PROPERTIES
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!sys_rst_n);

  // every plan entry yields exactly one record, in order of aperture end
  p_sched_once :
  assert property (!sched_duplicate_q)
  else $error("plan entry announced twice");
  p_record_known :
  assert property (!record_unknown_q)
  else $error("record for an entry never announced, or reported twice");
  p_record_order :
  assert property (!record_out_of_order_q)
  else $error("record out of due order");
  p_record_progress :
  assert property (!record_stale_q)
  else $error("announced entry never reported");
  p_record_tlast :
  assert property (m_axis_rec_tvalid |-> m_axis_rec_tlast)
  else $error("record beat without tlast");
  p_record_stable :
  assert property (m_axis_rec_tvalid && !m_axis_rec_tready |=> m_axis_rec_tvalid && $stable(
      m_axis_rec_tdata
  ))
  else $error("record beat changed before it was taken");

  p_frame_complete :
  assert property (!frame_incomplete_q)
  else $error("entries of a frame never announced to the report");

  // no context ever holds two bursts
  p_arm_free :
  assert property (!arm_of_held_q)
  else $error("context armed while held");
  p_arm_release_gap :
  assert property (!arm_too_soon_q)
  else $error("context armed in the cycle after its release");
  p_release_held :
  assert property (!release_of_free_q)
  else $error("release of a context not held");
  p_event_held :
  assert property (!event_on_free_q)
  else $error("unit event for a context not held");
  p_event_once :
  assert property (!event_twice_q)
  else $error("second outcome or reservation for one arm");
  p_release_drain :
  assert property (!release_wrong_q)
  else $error("context release does not follow the drain rule");
  p_record_after_release :
  assert property (!record_before_release_q)
  else $error("record of an armed entry left before its context was released");
  p_out_release :
  assert property (!out_busy_at_release_q)
  else $error("soft-bit writer still busy with a context at its release");

  // each burst's soft bits are contiguous and complete, or dropped whole
  p_packet_contiguous :
  assert property (!packet_interleaved_q)
  else $error("soft-bit packets interleaved");
  p_packet_complete :
  assert property (!packet_incomplete_q)
  else $error("soft-bit packet truncated or overlong");
  p_packet_keep :
  assert property (!packet_tkeep_q)
  else $error("soft-bit tkeep wrong");
  p_llr_stable :
  assert property (m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ) && $stable(
      m_axis_llr_tkeep
  ))
  else $error("soft-bit beat changed before it was taken");

  // the plan swap is atomic
  p_arm_bank :
  assert property (!arm_wrong_bank_q)
  else $error("arm does not match the bank of its frame");
  p_arm_order :
  assert property (!arm_out_of_order_q)
  else $error("arms of one rate out of walk order");

  // only valid entries are armed, so every unit can take the bits per symbol from the arm
  p_arm_valid_entry :
  assert property (plan_all_arm_valid |-> plan_all_arm.entry.modulation != MOD_RSVD
      && plan_all_arm.entry.length inside {[LEN_W'(LEN_MIN) : LEN_W'(LEN_MAX)]})
  else $error("an invalid entry was armed");

endmodule
