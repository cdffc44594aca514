// Pop schedule, sample order, buffer bounds and release rules of one matched filter.
module jh_loops_mf_checker
  import jh_pkg::*;
  import jh_loops_pkg::*;
  import jh_select_pkg::out_tag_t;
#(
    parameter logic [PIPE_W-1:0] PIPE = '0
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input logic                    load_mf_valid,
    input logic [      SLOT_W-1:0] load_mf_slot,
    input logic [SAMPLE_IDX_W-1:0] load_mf_first,

    input logic              plan_mf_release_valid,
    input logic [SLOT_W-1:0] plan_mf_release_slot,

    input logic            [SLOTS_PER_PIPE-1:0] hold_loops_ready,
    input logic                                 hold_loops_valid,
    input jh_wide_sample_t                      hold_loops_sample,
    input logic                                 loops_hold_pop_valid,
    input logic            [        SLOT_W-1:0] loops_hold_pop_slot,
    input logic            [        SLOT_W-1:0] schedule_q,
    input logic                                 theta_load_q,
    input logic            [        SLOT_W-1:0] theta_slot_q,

    input logic              valid_p2,
    input logic [SLOT_W-1:0] slot_p2,
    input logic              entry_p2,
    input logic              write_valid,
    input out_tag_t          rrc_tag,

    input logic              engine_mf_pop_valid,
    input logic [SLOT_W-1:0] engine_mf_pop_slot
    // verilator lint_on UNUSEDSIGNAL
);

  // The reset both clears the flops and disables the properties.
  // verilator lint_off SYNCASYNCNET
  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int COUNT_W = $clog2(MF_BUFFER_DEPTH + 1) + 1;
  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(MF_BUFFER_DEPTH);

  // TRACKING
  logic [SLOTS_PER_PIPE-1:0] ready_q;
  logic [SLOTS_PER_PIPE-1:0][SAMPLE_IDX_W-1:0] expect_q;  // index of the next sample
  logic [SLOTS_PER_PIPE-1:0][COUNT_W-1:0] flight_q;  // pops not yet written or returned
  logic [SLOTS_PER_PIPE-1:0][COUNT_W-1:0] fill_q;  // outputs the engine has not taken
  logic [HOLD_READ_LATENCY-1:0] pop_delay_q;
  logic [HOLD_READ_LATENCY-1:0][SLOT_W-1:0] pop_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
      expect_q <= '0;
      flight_q <= '0;
      fill_q <= '0;
      pop_delay_q <= '0;
      pop_slot_q <= '0;
    end else begin
      ready_q <= hold_loops_ready;
      pop_delay_q <= {pop_delay_q[HOLD_READ_LATENCY-2:0], loops_hold_pop_valid};
      pop_slot_q[0] <= loops_hold_pop_slot;
      for (int i = 1; i < HOLD_READ_LATENCY; i++) pop_slot_q[i] <= pop_slot_q[i-1];
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (plan_mf_release_valid && plan_mf_release_slot == SLOT_W'(s)) begin
          flight_q[s]  <= '0;
          fill_q[s]    <= '0;
        end else begin
          if (load_mf_valid && load_mf_slot == SLOT_W'(s)) begin
            expect_q[s] <= load_mf_first;
          end else if (hold_loops_valid && pop_slot_q[HOLD_READ_LATENCY-1] == SLOT_W'(s)) begin
            expect_q[s] <= hold_loops_sample.index + 1'b1;
          end
          flight_q[s] <= flight_q[s] +
              COUNT_W'(loops_hold_pop_valid && loops_hold_pop_slot == SLOT_W'(s)) -
              COUNT_W'(valid_p2 && !entry_p2 && slot_p2 == SLOT_W'(s)) -
              COUNT_W'(write_valid && rrc_tag.slot == SLOT_W'(s));
          fill_q[s] <= fill_q[s] + COUNT_W'(write_valid && rrc_tag.slot == SLOT_W'(s)) -
              COUNT_W'(engine_mf_pop_valid && engine_mf_pop_slot == SLOT_W'(s));
        end
      end
    end
  end

  // PROPERTIES
  a_pop_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      loops_hold_pop_valid |-> loops_hold_pop_slot == schedule_q - 1'b1)
  else $error("pipe %0d popped slot %0d outside its schedule cycle", PIPE, loops_hold_pop_slot);

  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      loops_hold_pop_valid |-> ready_q[loops_hold_pop_slot])
  else $error("pipe %0d popped slot %0d without a ready sample", PIPE, loops_hold_pop_slot);

  a_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_loops_valid == pop_delay_q[HOLD_READ_LATENCY-1])
  else $error("pipe %0d: hold data without a pop %0d cycles before", PIPE, HOLD_READ_LATENCY);

  a_hold_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_loops_valid |-> hold_loops_sample.ctx == {PIPE, pop_slot_q[HOLD_READ_LATENCY-1]})
  else $error("pipe %0d: sample of ctx %0d for a pop of slot %0d", PIPE, hold_loops_sample.ctx,
              pop_slot_q[HOLD_READ_LATENCY-1]);

  a_hold_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_loops_valid |-> hold_loops_sample.index == expect_q[pop_slot_q[HOLD_READ_LATENCY-1]])
  else $error("pipe %0d slot %0d: sample %0d where %0d was due", PIPE,
              pop_slot_q[HOLD_READ_LATENCY-1], hold_loops_sample.index,
              expect_q[pop_slot_q[HOLD_READ_LATENCY-1]]);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> fill_q[rrc_tag.slot] < DEPTH)
  else $error("pipe %0d slot %0d: output buffer overflow", PIPE, rrc_tag.slot);

  a_engine_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_mf_pop_valid |-> fill_q[engine_mf_pop_slot] != '0)
  else $error("pipe %0d slot %0d: engine pop of an empty buffer", PIPE, engine_mf_pop_slot);

  a_phase_before_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      theta_load_q |-> !(loops_hold_pop_valid && loops_hold_pop_slot == theta_slot_q))
  else $error("pipe %0d slot %0d: pop before the NCO phase is loaded", PIPE, theta_slot_q);

  a_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_mf_release_valid |->
      flight_q[plan_mf_release_slot] == '0 && fill_q[plan_mf_release_slot] == '0)
  else $error("pipe %0d slot %0d released with %0d samples in the filter and %0d outputs queued",
              PIPE, plan_mf_release_slot, flight_q[plan_mf_release_slot],
              fill_q[plan_mf_release_slot]);

endmodule

bind jh_loops_mf jh_loops_mf_checker #(
    .PIPE(PIPE)
) u_mf_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .load_mf_valid        (load_mf_valid),
    .load_mf_slot         (load_mf_slot),
    .load_mf_first        (load_mf_first),
    .plan_mf_release_valid(plan_mf_release_valid),
    .plan_mf_release_slot (plan_mf_release_slot),
    .hold_loops_ready     (hold_loops_ready),
    .hold_loops_valid     (hold_loops_valid),
    .hold_loops_sample    (hold_loops_sample),
    .loops_hold_pop_valid (loops_hold_pop_valid),
    .loops_hold_pop_slot  (loops_hold_pop_slot),
    .schedule_q           (schedule_q),
    .theta_load_q         (theta_load_q),
    .theta_slot_q         (theta_slot_q),
    .valid_p2             (valid_p2),
    .slot_p2              (slot_p2),
    .entry_p2             (entry_p2),
    .write_valid          (write_valid),
    .rrc_tag              (rrc_tag),
    .engine_mf_pop_valid  (engine_mf_pop_valid),
    .engine_mf_pop_slot   (engine_mf_pop_slot)
);
