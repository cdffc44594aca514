// Proof harness for the plan and report units at small sizes.
module jh_plan_report_formal
  import jh_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           frame_strobe,
    input logic                           dp_reset_bit,
    input logic             [GUARD_W-1:0] guard,
    input logic             [        7:0] search,
    input logic                           win_valid,
    input jh_plan_win_req_t               win_req,
    input logic                           rec_tready
);

  localparam int NUM_ENTRIES = 2;
  localparam int NUM_CONTEXTS = 2;
  localparam int QUEUE_DEPTH = 2;
  // A(r) for rate codes 3 to 0: mixed rates arm out of plan order
  localparam logic [3:0][ARM_LEAD_W-1:0] LEADS = {12'd2, 12'd2, 12'd3, 12'd4};
  localparam int NUM_SLOTS = 4;
  localparam int FRAME_SLOTS = 8;  // frames told apart by their low three bits
  localparam int STALE_TICKS = 64;

  // SETUP
  logic init_q = 1'b1;
  logic dp_rst_n;
  logic dp_rst_data_n;
  logic dp_hold;
  jh_cfg_plan_t plan_cfg;
  logic win_rsp_valid;
  jh_plan_win_rsp_t win_rsp;
  jh_plan_status_t plan_status;
  logic [TICK_W-1:0] tick;
  logic arm_valid;
  jh_arm_t arm;
  logic release_valid;
  logic [CTX_W-1:0] release_ctx;
  logic sched_valid;
  jh_sched_t sched;
  logic slot_valid;
  jh_report_status_t report_status;
  logic rec_tvalid;
  logic [AXIS_W-1:0] rec_tdata;
  logic rec_tlast;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
    assume (guard < GUARD_W'(4));
`ifdef JH_PROVE_ATOMIC_SWAP
    // the swap proof needs the smaller request space to finish
    if (win_valid) begin
      assume (win_req.addr[PLAN_WIN_ADDR_W-1:3] == '0);
    end
    if (win_valid && win_req.commit) begin
      assume (win_req.wdata < 32'd4);
    end
`endif
    if (win_valid && win_req.write && !win_req.commit && win_req.addr[1:0] == 2'd0) begin
      assume (win_req.wdata < 32'd16);
    end
    if (win_valid && win_req.write && !win_req.commit && win_req.addr[1:0] == 2'd2) begin
      assume (win_req.wdata[12:8] == 5'd0);
`ifdef JH_PROVE_RECORD_ORDER
      // rate codes 0 and 3 only, the longest and the shortest lookahead
      assume (win_req.wdata[17] == win_req.wdata[16]);
`endif
    end
`ifdef JH_RECORDS_ALWAYS_READY
    assume (rec_tready);
`endif
  end

  assign plan_cfg.guard = guard;
  assign plan_cfg.time_offset = '0;

  jh_rst_sync_request u_dp_rst_sync (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .rst_request(dp_reset_bit),
      .rst_out_n  (dp_rst_n),
      .rst_data_n (dp_rst_data_n)
  );

  assign dp_hold = dp_reset_bit || !dp_rst_data_n;

  jh_plan #(
      .NUM_ENTRIES          (NUM_ENTRIES),
      .NUM_CONTEXTS         (NUM_CONTEXTS),
      .FRAME_LEAD_TICKS     (8),
      .ARM_LEAD_TICKS       (LEADS),
      .QUEUE_DEPTH          (QUEUE_DEPTH),
      .REJECT_WORDS         (8),
      .REPORT_LATENCY_CYCLES(8),
      .ARM_MIN_LEAD_TICKS   (2),
      .RESTART_WAIT_CYCLES  (2),
      .DURATION_SHIFT       (12),
      .DRAIN_SHIFT          (12),
      .NUM_SLOTS            (NUM_SLOTS),
      .TICK_RESET           (48'hFFFF_FFFF_FFF0)
  ) u_plan (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .dp_hold                  (dp_hold),
      .frame_plan_strobe        (frame_strobe),
      .host_plan_cfg            (plan_cfg),
      .host_plan_search         (search),
      .host_plan_win_valid      (win_valid),
      .host_plan_win_req        (win_req),
      .plan_host_win_valid      (win_rsp_valid),
      .plan_host_win_rsp        (win_rsp),
      .plan_host_status         (plan_status),
      .plan_all_tick            (tick),
      .plan_all_arm_valid       (arm_valid),
      .plan_all_arm             (arm),
      .plan_all_release_valid   (release_valid),
      .plan_all_release_ctx     (release_ctx),
      .plan_report_sched_valid  (sched_valid),
      .plan_report_sched        (sched),
      .report_plan_slot_valid   (slot_valid)
  );

  // Every slot fits in the due list, and records move to the queue one cycle ahead.
  jh_report #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .REJECT_DEPTH    (8),
      .RECORD_DEPTH    (4),
      .NUM_SLOTS       (NUM_SLOTS),
      .ORDER_DEPTH     (NUM_SLOTS),
      .MOVE_LEAD_CYCLES(1)
  ) u_report (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_report_dp_reset     (dp_reset_bit),
      .dp_hold                  (dp_hold),
      .plan_report_sched_valid  (sched_valid),
      .plan_report_sched        (sched),
      .plan_all_tick            (tick),
      .sob_all_outcome_valid    ('0),
      .sob_all_outcome          ('0),
      .acq_all_valid            (1'b0),
      .acq_all_result           ('0),
      .loops_report_valid       ('0),
      .loops_report_end         ('0),
      .demap_report_valid       ('0),
      .demap_report_end         ('0),
      .out_report_valid         (1'b0),
      .out_report_reserve       ('0),
      .plan_all_release_valid   (release_valid),
      .plan_all_release_ctx     (release_ctx),
      .report_plan_slot_valid   (slot_valid),
      .report_host_status       (report_status),
      .m_axis_rec_tvalid        (rec_tvalid),
      .m_axis_rec_tready        (rec_tready),
      .m_axis_rec_tdata         (rec_tdata),
      .m_axis_rec_tlast         (rec_tlast)
  );

`ifdef JH_PROVE_CONTEXT_ONCE
  // NO CONTEXT ARMED TWICE BEFORE ITS RELEASE
  logic [NUM_CONTEXTS-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (arm_valid && arm.ctx == CTX_W'(c)) begin
          held_q[c] <= 1'b1;
        end else if (release_valid && release_ctx == CTX_W'(c)) begin
          held_q[c] <= 1'b0;
        end
      end
    end
  end

  // NO ENTRY WAITS PAST ITS ARM CYCLE BY MORE THAN THE MARGIN
  // With two contexts the margin is two cycles. The first cycle an entry may be taken is the
  // later of its arm cycle, the cycle after its write into its queue and that of the entry
  // ahead of it. A longer wait needs a rejection at the arm stage in the meantime, or every
  // context held when the entry is taken.
  // Ticks are compared on 16 bits, exact for the spans a bounded run reaches.
  localparam int MARGIN_TICKS = TICKS_PER_CYCLE * NUM_CONTEXTS;
  localparam int SPAN_W = 16;
  logic [3:0][QUEUE_DEPTH-1:0][SPAN_W-1:0] ready_q;
  logic [3:0][SPAN_W-1:0] last_ready_q;
  logic [3:0] wr_q;
  logic [3:0] rd_q;
  logic reject_seen_q;
  logic [SPAN_W-1:0] reject_tick_q;
  logic [3:0] push;
  logic [3:0] take;
  logic [SPAN_W-1:0] push_arm_tick;
  logic [SPAN_W-1:0] now;

  assign push = u_plan.u_arm.push;
  assign take = u_plan.u_arm.take_pick;
  assign push_arm_tick = u_plan.u_arm.push_arm_tick[SPAN_W-1:0];
  assign now = tick[SPAN_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q <= '0;
      rd_q <= '0;
      last_ready_q <= '0;
      reject_seen_q <= 1'b0;
    end else begin
      for (int r = 0; r < 4; r++) begin
        if (push[r]) begin
          logic [SPAN_W-1:0] ready;
          ready = ($signed(push_arm_tick - (now + 16'd2)) > 0) ? push_arm_tick : now + 16'd2;
          if ($signed(last_ready_q[r] - ready) > 0) begin
            ready = last_ready_q[r];
          end
          ready_q[r][wr_q[r]] <= ready;
          last_ready_q[r] <= ready;
          wr_q[r] <= !wr_q[r];
        end
        if (take[r]) begin
          rd_q[r] <= !rd_q[r];
        end
      end
      if (u_plan.u_arm.arm_reject) begin
        reject_seen_q <= 1'b1;
        reject_tick_q <= now;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      if (rst_n && take[r]) begin
        logic [SPAN_W-1:0] wait_ticks;
        logic [SPAN_W-1:0] since_reject;
        wait_ticks = now - ready_q[r][rd_q[r]];
        since_reject = reject_tick_q - ready_q[r][rd_q[r]];
        assert ($signed(wait_ticks) < MARGIN_TICKS || u_plan.u_arm.no_context ||
                (reject_seen_q && !since_reject[SPAN_W-1]));
      end
    end
  end

  always_comb begin
    if (rst_n && arm_valid) begin
      assert (arm.ctx < CTX_W'(NUM_CONTEXTS));
      assert (!held_q[arm.ctx[0]]);
      assert (!(release_valid && release_ctx == arm.ctx));
    end
  end

  logic rearmed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rearmed_q <= 1'b0;
    end else if (release_valid) begin
      rearmed_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (arm_valid && arm.ctx == CTX_W'(1));
      cover (arm_valid && rearmed_q);
    end
  end
`endif

`ifdef JH_PROVE_ATOMIC_SWAP
  // EVERY ARM CARRIES THE OFFSET THE HOST WROTE TO THE BANK OF ITS FRAME
  // The offset serves as the entry's tag: it steers nothing else, and the solver picks it freely.
  logic [1:0][NUM_ENTRIES-1:0][3:0] bank_tag_q;
  logic [1:0][NUM_ENTRIES-1:0] bank_tagged_q;
  logic active_q;
  logic pending_q;
  logic [FRAME_SLOTS-1:0] frame_bank_q;
  logic [FRAME_SLOTS-1:0] frame_known_q;
  // An examined entry may arm after its bank has become the shadow and been written again, so
  // each frame keeps the tags of its bank as they stood at its strobe.
  logic [FRAME_SLOTS-1:0][NUM_ENTRIES-1:0][3:0] frame_tag_q;
  logic [FRAME_SLOTS-1:0][NUM_ENTRIES-1:0] frame_tagged_q;
  logic [1:0] req_valid_q;
  jh_plan_win_req_t [1:0] req_q;
  logic strobe_q;
  logic [FRAME_NUM_W-1:0] frame_q;
  logic swap_now;
  logic [2:0] arm_slot;
  logic [2:0] prev_slot;
  logic arm_bank;

  assign swap_now  = strobe_q && (plan_status.frame != frame_q);
  assign arm_slot  = arm.frame[2:0];
  assign prev_slot = arm_slot - 3'd1;
  assign arm_bank  = frame_bank_q[arm_slot];

  always_comb begin
    if (win_valid && win_req.write && !win_req.commit && win_req.addr[1:0] == 2'd1) begin
      assume (win_req.wdata < 32'd16);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      pending_q <= 1'b0;
      frame_known_q <= '0;
      bank_tagged_q <= '0;
      req_valid_q <= '0;
      strobe_q <= 1'b0;
      frame_q <= '0;
    end else begin
      logic active_now;
      logic pending_now;
      req_valid_q <= {req_valid_q[0], win_valid};
      req_q <= {req_q[0], win_req};
      strobe_q <= frame_strobe;
      frame_q <= plan_status.frame;
      active_now  = active_q;
      pending_now = pending_q;
      if (req_valid_q[1] && !win_rsp.error) begin
        if (req_q[1].commit) begin
          pending_now = 1'b1;
        end else if (req_q[1].write && req_q[1].addr[1:0] == 2'd1) begin
          bank_tag_q[!active_q][req_q[1].addr[2]] <= req_q[1].wdata[3:0];
          bank_tagged_q[!active_q][req_q[1].addr[2]] <= 1'b1;
        end
      end
      if (swap_now) begin
        if (pending_now) begin
          active_now  = !active_now;
          pending_now = 1'b0;
        end
        frame_bank_q[plan_status.frame[2:0]]  <= active_now;
        frame_known_q[plan_status.frame[2:0]] <= 1'b1;
        frame_tag_q[plan_status.frame[2:0]]   <= bank_tag_q[active_now];
        frame_tagged_q[plan_status.frame[2:0]] <= bank_tagged_q[active_now];
      end
      active_q  <= active_now;
      pending_q <= pending_now;
    end
  end

  always_comb begin
    if (rst_n && arm_valid) begin
      assert (frame_known_q[arm_slot]);
      assert (arm.index < PLAN_IDX_W'(NUM_ENTRIES));
      if (frame_known_q[arm_slot] && frame_tagged_q[arm_slot][arm.index[0]]) begin
        assert (arm.entry.offset == 32'(frame_tag_q[arm_slot][arm.index[0]]));
      end
    end
    // an arm of a tagged entry in a frame whose bank differs from the previous frame's
    if (rst_n) begin
      cover (arm_valid && frame_known_q[arm_slot] && frame_tagged_q[arm_slot][arm.index[0]] &&
             frame_known_q[prev_slot] && (frame_bank_q[prev_slot] != arm_bank));
    end
  end
`endif

`ifdef JH_PROVE_RECORD_ORDER
  // ONE RECORD PER ANNOUNCED ENTRY, IN DUE ORDER, WITHIN A BOUND OF ITS DUE TICK
  // A record of an armed entry leaves only after its context is released, because the
  // release fills its slot of the record store.
  logic [NUM_CONTEXTS-1:0][FRAME_NUM_W+PLAN_IDX_W-1:0] armed_key_q;
  jh_record_t context_record;
  logic context_record_pop;

  assign context_record = rec_tdata;
  assign context_record_pop = rec_tvalid && rec_tready &&
      (context_record.status inside {STATUS_DETECTED, STATUS_MISSED, STATUS_ABORTED});

  always_ff @(posedge clk) begin
    if (arm_valid) begin
      armed_key_q[arm.ctx[0]] <= {arm.frame, arm.index};
    end
  end

  logic [NUM_CONTEXTS-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (arm_valid && arm.ctx == CTX_W'(c)) begin
          held_q[c] <= 1'b1;
        end else if (release_valid && release_ctx == CTX_W'(c)) begin
          held_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && context_record_pop) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        assert (!(held_q[c] && armed_key_q[c] == {context_record.frame, context_record.index}));
      end
    end
    if (rst_n) begin
      cover (context_record_pop && context_record.ctx == CTX_W'(1));
    end
  end

  localparam int SLOTS = FRAME_SLOTS * NUM_ENTRIES;
  logic [SLOTS-1:0] announced_q;
  logic [SLOTS-1:0][TICK_W-1:0] due_q;
  logic have_last_q;
  logic [TICK_W-1:0] last_due_q;
  logic [FRAME_NUM_W-1:0] last_frame_q;
  logic [PLAN_IDX_W-1:0] last_index_q;
  jh_record_t record;
  logic [3:0] record_slot;
  logic record_pop;
  logic [TICK_W-1:0] due_step;
  logic [FRAME_NUM_W-1:0] frame_step;

  assign record = rec_tdata;
  assign record_slot = {record.frame[2:0], record.index[0]};
  assign record_pop = rec_tvalid && rec_tready;
  assign due_step = due_q[record_slot] - last_due_q;
  assign frame_step = record.frame - last_frame_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      announced_q <= '0;
      have_last_q <= 1'b0;
    end else begin
      if (record_pop) begin
        announced_q[record_slot] <= 1'b0;
        have_last_q <= 1'b1;
        last_due_q <= due_q[record_slot];
        last_frame_q <= record.frame;
        last_index_q <= record.index;
      end
      if (sched_valid) begin
        for (int i = 0; i < NUM_ENTRIES; i++) begin
          if (PLAN_IDX_W'(i) >= sched.index && PLAN_IDX_W'(i) <= sched.last_index) begin
            announced_q[{sched.frame[2:0], 1'(i)}] <= 1'b1;
            due_q[{sched.frame[2:0], 1'(i)}] <= sched.due_tick;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n && sched_valid) begin
      assert (sched.last_index < PLAN_IDX_W'(NUM_ENTRIES));
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (PLAN_IDX_W'(i) >= sched.index && PLAN_IDX_W'(i) <= sched.last_index) begin
          assert (!announced_q[{sched.frame[2:0], 1'(i)}]);
        end
      end
    end
    if (rst_n && record_pop) begin
      assert (record.index < PLAN_IDX_W'(NUM_ENTRIES));
      assert (announced_q[record_slot]);
      if (have_last_q) begin
        assert (!due_step[TICK_W-1]);
        if (due_step == '0) begin
          assert (!frame_step[FRAME_NUM_W-1]);
          assert (frame_step != '0 || record.index > last_index_q);
        end
      end
    end
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (announced_q[s]) begin
          logic [TICK_W-1:0] wait_ticks;
          wait_ticks = tick - due_q[s];
          assert (wait_ticks[TICK_W-1] || wait_ticks < TICK_W'(STALE_TICKS));
        end
      end
      cover (record_pop && have_last_q && record.status == STATUS_MISSED);
      cover (record_pop && record.status == STATUS_FRAME_ENDED);
    end
  end
`endif

endmodule
