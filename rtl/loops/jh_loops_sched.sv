// Issue scheduler of one loop engine, round robin over ready contexts.
module jh_loops_sched
  import jh_pkg::*;
#(
    parameter int COUNT_W = 13
) (
    input logic clk,
    input logic rst_n,

    input logic               load_valid,
    input logic [ SLOT_W-1:0] load_slot,
    input logic [COUNT_W-1:0] load_total,  // samples to issue

    input logic              stop_valid,
    input logic [SLOT_W-1:0] stop_slot,

    input logic [SLOTS_PER_PIPE-1:0] hold_loops_ready,

    output logic               loops_hold_pop_valid,
    output logic [ SLOT_W-1:0] loops_hold_pop_slot,
    output logic [COUNT_W-1:0] pop_index,             // sample number within the burst
    output logic               pop_last
);

  localparam int COOL_W = $clog2(LOOP_ISSUE_CYCLES);

  logic [SLOTS_PER_PIPE-1:0][COUNT_W-1:0] issued_q;
  logic [SLOTS_PER_PIPE-1:0][COUNT_W-1:0] total_q;
  logic [SLOTS_PER_PIPE-1:0][COOL_W-1:0] cool_q;
  logic [SLOTS_PER_PIPE-1:0] eligible;
  logic [SLOT_W-1:0] rr_next_q;
  logic [SLOT_W-1:0] grant_slot;
  logic grant;

  // ELIGIBILITY AND ROUND ROBIN
  always_comb begin
    for (int s = 0; s < SLOTS_PER_PIPE; s++) begin
      eligible[s] = hold_loops_ready[s] && (issued_q[s] != total_q[s]) && (cool_q[s] == '0);
    end
    grant = |eligible;
    grant_slot = '0;
    for (int i = SLOTS_PER_PIPE - 1; i >= 0; i--) begin
      if (eligible[SLOT_W'(rr_next_q+SLOT_W'(i))]) grant_slot = SLOT_W'(rr_next_q + SLOT_W'(i));
    end
  end

  // PER-CONTEXT COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      total_q <= '0;
      cool_q <= '0;
      rr_next_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS_PER_PIPE; s++) begin
        if (grant && grant_slot == SLOT_W'(s)) begin
          cool_q[s] <= COOL_W'(LOOP_ISSUE_CYCLES - 1);
        end else if (cool_q[s] != '0) begin
          cool_q[s] <= cool_q[s] - COOL_W'(1);
        end
        if (load_valid && load_slot == SLOT_W'(s)) begin
          issued_q[s] <= '0;
          total_q[s]  <= load_total;
        end else if (stop_valid && stop_slot == SLOT_W'(s)) begin
          issued_q[s] <= '0;
          total_q[s]  <= '0;
        end else if (grant && grant_slot == SLOT_W'(s)) begin
          issued_q[s] <= issued_q[s] + COUNT_W'(1);
        end
      end
      if (grant) rr_next_q <= grant_slot + SLOT_W'(1);
    end
  end

  // REGISTERED POP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loops_hold_pop_valid <= 1'b0;
      loops_hold_pop_slot <= '0;
      pop_index <= '0;
      pop_last <= 1'b0;
    end else begin
      loops_hold_pop_valid <= grant;
      if (grant) begin
        loops_hold_pop_slot <= grant_slot;
        pop_index <= issued_q[grant_slot];
        pop_last <= (issued_q[grant_slot] + COUNT_W'(1)) == total_q[grant_slot];
      end
    end
  end

endmodule
