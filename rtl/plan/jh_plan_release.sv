// Contexts held, their drain times and release, and the count of record slots in use.
module jh_plan_release
  import jh_pkg::*;
#(
    parameter int NUM_CONTEXTS = NUM_CTX,
    parameter int REPORT_LATENCY_CYCLES = REPORT_LATENCY,
    parameter int DRAIN_SHIFT = 0,  // shortens drain times for proofs at small sizes
    parameter int NUM_SLOTS = RECORD_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input logic [TICK_W-1:0] tick_q,           // low bits for the drain compare
    // verilator lint_on UNUSEDSIGNAL
    input logic [       7:0] host_plan_search,

    // ALLOCATION
    input  logic                    queue_now,
    input  logic                    arm_now,
    input  logic                    arm_reject,
    output logic [       CTX_W-1:0] free_ctx,
    output logic [NUM_CONTEXTS-1:0] held_q,
    output logic [NUM_CONTEXTS-1:0] held_now,    // held_q and the context taken in this cycle
    output logic                    no_slot,

    // CONTEXTS ON THEIR WAY TO THE ARM
    input logic                take1_ctx_q,
    input logic    [CTX_W-1:0] take1_ctx_id_q,
    input logic                arm_valid_q,
    // verilator lint_off UNUSEDSIGNAL
    input jh_arm_t             arm_q,           // context, close tick and rate
    // verilator lint_on UNUSEDSIGNAL

    output logic             plan_all_release_valid,
    output logic [CTX_W-1:0] plan_all_release_ctx,
    input  logic             report_plan_slot_valid
);

  localparam int DRAIN_TICK_W = 15;
  localparam int DRAIN_EXTRA_W = 16;
  // Drain ticks are compared by their modular difference on the low bits. Any 21-bit duration
  // keeps a drain tick within 2^22 ticks of the timebase, which makes the comparison exact.
  localparam int DRAIN_CMP_W = 23;
  localparam int SLOT_COUNT_W = $clog2(NUM_SLOTS + 1);
  localparam logic [SLOT_COUNT_W-1:0] SLOTS_ALL = SLOT_COUNT_W'($unsigned(NUM_SLOTS));
  localparam logic [DRAIN_CMP_W-1:0] DRAIN_LOOK = DRAIN_CMP_W'(2 * TICKS_PER_CYCLE);
  localparam int DRAIN_MAX = (int'(DRAIN_BASE[3]) + DRAIN_STEP * 255 - int'($signed(
      DRAIN_CREDIT[3]
  ))) >> DRAIN_SHIFT;

  // The longest drain, the release queue and the copy into the record store must fit in L.
  if (2 * REPORT_LATENCY_CYCLES < DRAIN_MAX + 2 * (NUM_CONTEXTS + 5)) begin : g_drain_check
    $error("the longest drain time does not fit in REPORT_LATENCY_CYCLES");
  end

  // FREE CONTEXT
  always_comb begin
    free_ctx = '0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (!held_q[c]) begin
        free_ctx = CTX_W'($unsigned(c));
      end
    end
  end

  // DRAIN TIME PER RATE
  logic [7:0] search_q;
  logic [3:0][DRAIN_EXTRA_W-1:0] drain_extra_q;  // signed steps term less the credit
  logic [3:0][DRAIN_TICK_W-1:0] drain_ticks_q;
  logic [DRAIN_EXTRA_W-1:0] drain_steps;  // 21 x search steps

  assign drain_steps = (DRAIN_EXTRA_W'(search_q) << 4) + (DRAIN_EXTRA_W'(search_q) << 2) +
      DRAIN_EXTRA_W'(search_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_q <= '0;
      drain_extra_q <= '0;
      drain_ticks_q <= '0;
    end else begin
      search_q <= host_plan_search;
      for (int r = 0; r < 4; r++) begin
        drain_extra_q[r] <= drain_steps - {DRAIN_CREDIT[r][DRAIN_W], DRAIN_CREDIT[r]};
        drain_ticks_q[r] <= (DRAIN_TICK_W'(DRAIN_BASE[r]) +
            (drain_extra_q[r][DRAIN_EXTRA_W-1] ? '0 : DRAIN_TICK_W'(drain_extra_q[r]))) >>
            DRAIN_SHIFT;
      end
    end
  end

  // CONTEXTS HELD AND THEIR RELEASE
  // Every context compares its own drain tick with the timebase, and the lowest-numbered
  // drained context is released, so contexts that drain together leave one per cycle.
  logic [NUM_CONTEXTS-1:0][DRAIN_CMP_W-1:0] drain_tick_q;
  logic [NUM_CONTEXTS-1:0] drained_q;
  logic [NUM_CONTEXTS-1:0] release_ready;
  logic release_any;
  logic [CTX_W-1:0] release_pick;
  logic release_valid_q;
  logic [CTX_W-1:0] release_ctx_q;
  logic [DRAIN_CMP_W-1:0] drain_look;
  logic [NUM_CONTEXTS-1:0] drain_stale;

  assign release_ready = drained_q & held_q;

  // A context on its way from the arm stage to the arm command still has its old drain tick.
  always_comb begin
    drain_stale = '0;
    if (arm_now) begin
      drain_stale[free_ctx] = 1'b1;
    end
    if (take1_ctx_q) begin
      drain_stale[take1_ctx_id_q] = 1'b1;
    end
    if (arm_valid_q) begin
      drain_stale[arm_q.ctx] = 1'b1;
    end
  end
  assign drain_look = tick_q[DRAIN_CMP_W-1:0] + DRAIN_LOOK;

  always_comb begin
    release_any  = |release_ready;
    release_pick = '0;
    for (int c = NUM_CONTEXTS - 1; c >= 0; c--) begin
      if (release_ready[c]) begin
        release_pick = CTX_W'($unsigned(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arm_valid_q) begin
      drain_tick_q[arm_q.ctx] <= arm_q.close_tick[DRAIN_CMP_W-1:0] +
          DRAIN_CMP_W'(drain_ticks_q[arm_q.entry.rate]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= '0;
      release_valid_q <= 1'b0;
      release_ctx_q <= '0;
      held_q <= '0;
    end else begin
      release_valid_q <= release_any;
      if (release_any) begin
        release_ctx_q <= release_pick;
      end
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        logic [DRAIN_CMP_W-1:0] drain_diff;
        drain_diff = drain_look - drain_tick_q[c];
        if (drain_stale[c]) begin
          drained_q[c] <= 1'b0;
        end else begin
          drained_q[c] <= !drain_diff[DRAIN_CMP_W-1];
        end
        if (arm_now && (free_ctx == CTX_W'($unsigned(c)))) begin
          held_q[c] <= 1'b1;
        end else if (release_any && (release_pick == CTX_W'($unsigned(c)))) begin
          held_q[c] <= 1'b0;
        end
      end
    end
  end

  // A context counts as held from its take cycle, the cycle before held_q shows it.
  always_comb begin
    held_now = held_q;
    if (arm_now) begin
      held_now[free_ctx] = 1'b1;
    end
  end

  assign plan_all_release_valid = release_valid_q;
  assign plan_all_release_ctx   = release_ctx_q;

  // RECORD SLOTS IN USE
  logic [SLOT_COUNT_W-1:0] slots_used_q;

  assign no_slot = slots_used_q == SLOTS_ALL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used_q <= '0;
    end else begin
      slots_used_q <= slots_used_q + SLOT_COUNT_W'(queue_now) - SLOT_COUNT_W'(arm_reject) -
          SLOT_COUNT_W'(report_plan_slot_valid);
    end
  end

endmodule
