// Assertions on the arm queues and the arm stage: room, order of service and the arming margin.
module jh_plan_arm_checker
  import jh_pkg::*;
#(
    parameter int QUEUE_DEPTH = ARM_QUEUE,
    parameter int MARGIN_CYCLES = ARM_MARGIN,
    localparam int OCC_W = $clog2(QUEUE_DEPTH + 1),
    localparam int PTR_W = $clog2(QUEUE_DEPTH)
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,

    input logic [TICK_W-1:0] tick_q,
    input logic [3:0] push,
    input logic [3:0] push_accept,
    input logic reject_push_valid,
    input logic reject_accept,
    input logic [3:0][OCC_W-1:0] occ_q,
    input logic [3:0] due,
    input logic [TICK_W-1:0] push_arm_tick,
    input logic [3:0] take_pick,
    input logic arm_reject,
    input logic no_context
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ROOM
  for (genvar r = 0; r < 4; r++) begin : g_room
    p_queue_room :
    assert property (push[r] |-> push_accept[r])
    else $error("arm queue %0d refused an entry", r);
    p_occupancy :
    assert property (occ_q[r] <= OCC_W'($unsigned(QUEUE_DEPTH)))
    else $error("arm queue %0d holds more than its depth", r);
  end
  p_reject_room :
  assert property (reject_push_valid |-> reject_accept)
  else $error("reject queue refused a reject");

  // SERVICE
  p_one_take :
  assert property ($onehot0(take_pick))
  else $error("arm stage took two entries in one cycle");
  p_take_when_due :
  assert property ((|due) |-> (|take_pick))
  else $error("arm stage idle while an entry is due");

  // ARMING MARGIN
  // An entry may first be taken at the later of its arm cycle and the cycle after its write
  // into the queue, or later still behind an entry of its queue whose tick was out of order.
  // An entry of a plan within capacity waits at most MARGIN_CYCLES - 1 cycles past that, so a
  // longer wait needs a rejection at the arm stage in the meantime, or every context held when
  // the entry is taken.
  logic [3:0][QUEUE_DEPTH-1:0][TICK_W-1:0] ready_tick_q;
  logic [3:0][TICK_W-1:0] last_ready_q;
  logic [3:0][PTR_W-1:0] wr_q;
  logic [3:0][PTR_W-1:0] rd_q;
  logic [TICK_W-1:0] reject_tick_q;
  logic reject_seen_q;
  logic [TICK_W-1:0] from_push;

  assign from_push = tick_q + TICK_W'($unsigned(TICKS_PER_CYCLE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= '0;
      rd_q <= '0;
      last_ready_q <= '0;
      reject_seen_q <= 1'b0;
      reject_tick_q <= '0;
    end else begin
      for (int r = 0; r < 4; r++) begin
        if (push[r]) begin
          logic [TICK_W-1:0] ready;
          ready = ($signed(push_arm_tick - from_push) > 0) ? push_arm_tick : from_push;
          if ($signed(last_ready_q[r] - ready) > 0) begin
            ready = last_ready_q[r];
          end
          ready_tick_q[r][wr_q[r]] <= ready;
          last_ready_q[r] <= ready;
          wr_q[r] <= wr_q[r] + 1'b1;
        end
        if (take_pick[r]) begin
          rd_q[r] <= rd_q[r] + 1'b1;
        end
      end
      if (arm_reject) begin
        reject_seen_q <= 1'b1;
        reject_tick_q <= tick_q;
      end
    end
  end

  for (genvar r = 0; r < 4; r++) begin : g_margin
    logic [TICK_W-1:0] wait_ticks;
    logic [TICK_W-1:0] since_reject;

    assign wait_ticks   = tick_q - ready_tick_q[r][rd_q[r]];
    assign since_reject = reject_tick_q - ready_tick_q[r][rd_q[r]];

    p_arm_margin :
    assert property (take_pick[r] |-> $signed(
        wait_ticks
    ) < $signed(
        TICK_W'($unsigned(TICKS_PER_CYCLE * MARGIN_CYCLES))
    ) || no_context || (reject_seen_q && !since_reject[TICK_W-1]))
    else $error("entry of rate %0d waited %0d ticks past its arm cycle", r, wait_ticks);
  end

endmodule

bind jh_plan_arm jh_plan_arm_checker #(
    .QUEUE_DEPTH  (QUEUE_DEPTH),
    .MARGIN_CYCLES(NUM_CONTEXTS)
) u_arm_checker (.*);
