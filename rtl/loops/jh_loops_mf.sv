// Carrier-centred matched filter of one pipe: hold pops, derotation and the interpolating RRC.
module jh_loops_mf
  import jh_pkg::*;
  import jh_loops_pkg::*;
  import jh_select_pkg::out_tag_t;
  import jh_select_table_pkg::TRACK;
  import jh_select_table_pkg::TRACK_PHASES;
#(
    parameter logic [PIPE_W-1:0] PIPE = '0
) (
    input logic clk,
    input logic rst_n,

    input logic                    load_mf_valid,   // start state for a context of this pipe
    input logic [      SLOT_W-1:0] load_mf_slot,
    input logic [            31:0] load_mf_theta,   // a cycle after the other fields
    input logic [            31:0] load_mf_step,
    // the first sample's index is checked by the bound checker alone
    // verilator lint_off UNUSEDSIGNAL
    input logic [SAMPLE_IDX_W-1:0] load_mf_first,
    // verilator lint_on UNUSEDSIGNAL
    input logic [SAMPLE_IDX_W-1:0] load_mf_target,
    input logic [   MF_FRAC_W-1:0] load_mf_frac,

    input logic              plan_mf_arm_valid,  // arm for a context of this pipe
    input logic [SLOT_W-1:0] plan_mf_arm_slot,
    input logic [ LEN_W-1:0] plan_mf_arm_length,

    input logic              plan_mf_release_valid,
    input logic [SLOT_W-1:0] plan_mf_release_slot,

    input  logic            [SLOTS_PER_PIPE-1:0] hold_loops_ready,
    input  logic                                 hold_loops_valid,
    // the context number of a sample is implied by its pop
    // verilator lint_off UNUSEDSIGNAL
    input  jh_wide_sample_t                      hold_loops_sample,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 loops_hold_pop_valid,
    output logic            [        SLOT_W-1:0] loops_hold_pop_slot,

    input  logic                                engine_mf_pop_valid,
    input  logic           [        SLOT_W-1:0] engine_mf_pop_slot,
    output logic       [SLOTS_PER_PIPE-1:0] mf_engine_ready,
    output logic                            mf_engine_valid,
    output mf_sample_t                      mf_engine_sample
);

  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int COUNT_W = LEN_W + 1;
  localparam int CREDIT_W = $clog2(MF_BUFFER_DEPTH + 1);
  localparam int TAPS = jh_select_pkg::RRC_TAPS;
  localparam int LINE = TAPS - 1;
  localparam int LINE_W = LINE * 2 * MF_IN_W;
  localparam int FILTER_PHASE_W = $clog2(TRACK_PHASES);
  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(MF_BUFFER_DEPTH);
  localparam logic [COUNT_W-1:0] PREAMBLE_OUTPUTS = COUNT_W'(2 * PREAMBLE_LEN - 12);
  localparam logic [MF_FRAC_W-1:0] FRAC_STEP = MF_FRAC_W'(MF_FRAC_STEP);
  localparam logic [MF_FRAC_W:0] FRAC_WRAP = (MF_FRAC_W + 1)'(MF_SAMPLE_UNITS);

  typedef mf_in_cplx_t [LINE-1:0] line_t;
  typedef mf_in_cplx_t [TAPS-1:0] window_t;

  // CONTEXT STATE
  logic [SLOTS_PER_PIPE-1:0] loaded_q;
  logic [SLOTS_PER_PIPE-1:0] stopped_q;  // final output made or feed ended
  logic [SLOTS_PER_PIPE-1:0] fresh_q;  // delay line not yet written
  logic [SLOTS_PER_PIPE-1:0][31:0] theta_q;
  logic [SLOTS_PER_PIPE-1:0][31:0] step_q;
  logic [SLOTS_PER_PIPE-1:0][SAMPLE_IDX_W-1:0] target_q;
  logic [SLOTS_PER_PIPE-1:0][MF_FRAC_W-1:0] frac_q;
  logic [SLOTS_PER_PIPE-1:0][COUNT_W-1:0] count_q;  // outputs made
  logic [SLOTS_PER_PIPE-1:0][COUNT_W-1:0] total_q;  // outputs the engine takes
  logic [SLOTS_PER_PIPE-1:0][CREDIT_W-1:0] credit_q;

  // POP SCHEDULE
  // Slot s may pop only in cycle s of the 8-cycle schedule, so each slot has one sample in the
  // derotator and delay line at a time.
  logic [SLOT_W-1:0] schedule_q;
  logic [SLOT_W-1:0] slot_d;
  logic pop_d;

  assign slot_d = schedule_q;
  assign pop_d = loaded_q[slot_d] && !stopped_q[slot_d] && hold_loops_ready[slot_d] &&
      (credit_q[slot_d] != '0) && !(plan_mf_release_valid && plan_mf_release_slot == slot_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      schedule_q <= '0;
      loops_hold_pop_valid <= 1'b0;
      loops_hold_pop_slot <= '0;
    end else begin
      schedule_q <= schedule_q + 1'b1;
      loops_hold_pop_valid <= pop_d;
      loops_hold_pop_slot <= slot_d;
    end
  end

  // POP STAGES 1 TO 2
  logic valid_p1;
  logic valid_p2;
  logic [SLOT_W-1:0] slot_p1;
  logic [SLOT_W-1:0] slot_p2;
  logic [10:0] phase_p1;  // NCO phase rounded by the derotator to 1,024 steps
  logic [10:0] phase_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
    end else begin
      valid_p1 <= loops_hold_pop_valid;
      valid_p2 <= valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (loops_hold_pop_valid) begin
      slot_p1  <= loops_hold_pop_slot;
      phase_p1 <= theta_q[loops_hold_pop_slot][31:21];
    end
    if (valid_p1) begin
      slot_p2  <= slot_p1;
      phase_p2 <= phase_p1;
    end
  end

  // OUTPUT DECISION
  // A wideband sample completes at most one output window, because the output step is longer
  // than a sample. The sample flagged last ends the context, and if it completes no window it
  // still passes on as a zero sample flagged last, so the engine pads the rest.
  logic emit_p2;
  logic entry_p2;
  logic final_p2;
  logic [MF_FRAC_W:0] frac_next;
  logic wrap_p2;

  assign emit_p2 = valid_p2 && hold_loops_sample.index == target_q[slot_p2];
  assign entry_p2 = emit_p2 || (valid_p2 && hold_loops_sample.last);
  assign final_p2 = hold_loops_sample.last ||
      (emit_p2 && count_q[slot_p2] + 1'b1 == total_q[slot_p2]);
  assign frac_next = (MF_FRAC_W + 1)'(frac_q[slot_p2]) + (MF_FRAC_W + 1)'(FRAC_STEP);
  assign wrap_p2 = frac_next >= FRAC_WRAP;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic entry;
    logic emit;
    logic last;
    logic fresh;
    logic [COUNT_W-1:0] count;
    logic [MF_FRAC_W-1:0] frac;
    logic [FILTER_PHASE_W-1:0] phase;  // filter phase, from stage 4 on
  } tag_t;

  tag_t tag_p2;
  tag_t [5:3] tag_q;
  logic [5:3] valid_q;

  always_comb begin
    tag_p2.slot  = slot_p2;
    tag_p2.entry = entry_p2;
    tag_p2.emit  = emit_p2;
    tag_p2.last  = final_p2;
    tag_p2.fresh = fresh_q[slot_p2];
    tag_p2.count = count_q[slot_p2];
    tag_p2.frac  = frac_q[slot_p2];
    tag_p2.phase = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[4:3], valid_p2};
  end

  // The filter phase is frac / 384, taken as (frac / 128) x 683 / 2048, exact over 0 to 767. It
  // is formed here, so that the filter's stage reads its table straight from a register.
  logic [MF_FRAC_W+2:0] phase_scaled;

  assign phase_scaled = (MF_FRAC_W + 3)'(tag_q[3].frac[MF_FRAC_W-1:7]) * (MF_FRAC_W + 3)'(unsigned'(683));

  always_ff @(posedge clk) begin
    if (valid_p2) tag_q[3] <= tag_p2;
    if (valid_q[3]) begin
      tag_q[4] <= tag_q[3];
      tag_q[4].phase <= FILTER_PHASE_W'(phase_scaled >> 11);
    end
    if (valid_q[4]) tag_q[5] <= tag_q[4];
  end

  // DEROTATION
  logic nco_valid;
  logic [SLOT_W-1:0] nco_slot;
  mf_in_cplx_t nco_sample;

  jh_select_nco #(
      .OUT_FRAC(MF_FRAC)
  ) u_nco (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_nco_valid    (valid_p2),
      .ctl_nco_slot     (slot_p2),
      .ctl_nco_phase    (phase_p2),
      .buffer_nco_sample(hold_loops_sample.data),
      .nco_pipe_valid   (nco_valid),
      .nco_pipe_slot    (nco_slot),
      .nco_pipe_sample  (nco_sample)
  );

  // DELAY LINES
  // Read in stage 4 and written back in stage 5, well before the slot's next sample.
  logic [LINE_W-1:0] line_read;
  line_t line_old;
  line_t line_new;
  window_t window;

  jh_ram_1r1w #(
      .DEPTH(SLOTS_PER_PIPE),
      .WIDTH(LINE_W)
  ) u_lines (
      .clk    (clk),
      .wr_en  (nco_valid),
      .wr_addr(nco_slot),
      .wr_data(LINE_W'(line_new)),
      .rd_en  (valid_q[4]),
      .rd_addr(tag_q[4].slot),
      .rd_data(line_read)
  );

  always_comb begin
    line_old = line_t'(line_read);
    if (tag_q[5].fresh) line_old = '0;
    line_new = line_t'({line_old[LINE-2:0], nco_sample});
    window = window_t'({line_old, nco_sample});
    if (!tag_q[5].emit) window = '0;
  end

  // INTERPOLATING RRC
  out_tag_t rrc_tag_in;
  logic rrc_valid;
  out_tag_t rrc_tag;
  mf_cplx_t rrc_sample;

  assign rrc_tag_in.slot  = tag_q[5].slot;
  assign rrc_tag_in.index = SAMPLE_IDX_W'(tag_q[5].count);
  assign rrc_tag_in.last  = tag_q[5].last;

  jh_select_rrc #(
      .PHASES     (TRACK_PHASES),
      .COEFS      (TRACK),
      .POSITION_W (FILTER_PHASE_W),
      .PHASE_MUL  (1),
      .PHASE_SHIFT(0),
      .IN_W       (MF_IN_W),
      .OUT_W      (MF_W),
      .SPLIT_SUMS (1'b1)
  ) u_rrc (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_rrc_valid     (valid_q[5] && tag_q[5].entry),
      .ctl_rrc_tag       (rrc_tag_in),
      .ctl_rrc_position   (tag_q[5].phase),
      .ctl_rrc_window    ($bits(window)'(window)),
      .rrc_tracker_valid (rrc_valid),
      .rrc_tracker_tag   (rrc_tag),
      .rrc_tracker_sample(rrc_sample)
  );

  // OUTPUT BUFFER
  logic write_valid;

  assign write_valid = rrc_valid && loaded_q[rrc_tag.slot];

  jh_loops_mf_buffer #(
      .PIPE(PIPE)
  ) u_buffer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mf_buffer_valid      (write_valid),
      .mf_buffer_tag        (rrc_tag),
      .mf_buffer_sample     (rrc_sample),
      .plan_mf_release_valid(plan_mf_release_valid),
      .plan_mf_release_slot (plan_mf_release_slot),
      .engine_mf_pop_valid  (engine_mf_pop_valid),
      .engine_mf_pop_slot   (engine_mf_pop_slot),
      .mf_engine_ready      (mf_engine_ready),
      .mf_engine_valid      (mf_engine_valid),
      .mf_engine_sample     (mf_engine_sample)
  );

  // CONTEXT REGISTERS
  // The NCO phase of a load comes a cycle after its other fields. It is in place before the
  // slot's first pop, which comes two cycles after the load at the earliest.
  logic theta_load_q;
  logic [SLOT_W-1:0] theta_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) theta_load_q <= 1'b0;
    else theta_load_q <= load_mf_valid;
  end

  always_ff @(posedge clk) begin
    if (load_mf_valid) theta_slot_q <= load_mf_slot;
  end

  // A pop takes a credit of the slot's buffer share, and the credit comes back when the engine
  // takes the output or when the sample makes none.
  logic [SLOTS_PER_PIPE-1:0] credit_take;
  logic [SLOTS_PER_PIPE-1:0][1:0] credit_give;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      credit_take[s] = pop_d && slot_d == SLOT_W'(s);
      credit_give[s] = 2'(valid_p2 && !entry_p2 && slot_p2 == SLOT_W'(s)) +
          2'(engine_mf_pop_valid && engine_mf_pop_slot == SLOT_W'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
      stopped_q <= '0;
      fresh_q <= '0;
      credit_q <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (plan_mf_release_valid && plan_mf_release_slot == SLOT_W'(s)) begin
          loaded_q[s] <= 1'b0;
          stopped_q[s] <= 1'b0;
          fresh_q[s] <= 1'b0;
          credit_q[s] <= '0;
          count_q[s] <= '0;
        end else if (load_mf_valid && load_mf_slot == SLOT_W'(s)) begin
          loaded_q[s] <= 1'b1;
          stopped_q[s] <= 1'b0;
          fresh_q[s] <= 1'b1;
          credit_q[s] <= CREDIT_FULL;
          count_q[s] <= '0;
        end else begin
          credit_q[s] <= credit_q[s] - CREDIT_W'(credit_take[s]) + CREDIT_W'(credit_give[s]);
          if (valid_p2 && slot_p2 == SLOT_W'(s)) begin
            fresh_q[s] <= 1'b0;
            if (entry_p2 && final_p2) stopped_q[s] <= 1'b1;
            if (emit_p2) count_q[s] <= count_q[s] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (plan_mf_arm_valid && plan_mf_arm_slot == SLOT_W'(s)) begin
        total_q[s] <= {plan_mf_arm_length, 1'b0} - PREAMBLE_OUTPUTS;
      end
      if (theta_load_q && theta_slot_q == SLOT_W'(s)) begin
        theta_q[s] <= load_mf_theta;
      end else if (loops_hold_pop_valid && loops_hold_pop_slot == SLOT_W'(s)) begin
        theta_q[s] <= theta_q[s] + step_q[s];
      end
      if (load_mf_valid && load_mf_slot == SLOT_W'(s)) begin
        step_q[s]   <= load_mf_step;
        target_q[s] <= load_mf_target;
        frac_q[s]   <= load_mf_frac;
      end else begin
        if (emit_p2 && slot_p2 == SLOT_W'(s)) begin
          target_q[s] <= target_q[s] + {{(SAMPLE_IDX_W - 2) {1'b0}}, wrap_p2, !wrap_p2};
          frac_q[s]   <= wrap_p2 ? MF_FRAC_W'(frac_next - FRAC_WRAP) : MF_FRAC_W'(frac_next);
        end
      end
    end
  end

endmodule
