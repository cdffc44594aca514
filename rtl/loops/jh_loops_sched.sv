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

    input logic              feed_end_valid,  // sample flagged last has arrived
    input logic [SLOT_W-1:0] feed_end_slot,

    input logic [SLOTS_PER_PIPE-1:0] mf_engine_ready,

    output logic               engine_mf_pop_valid,
    output logic [ SLOT_W-1:0] engine_mf_pop_slot,
    output logic               issue_valid,           // pop or padding
    output logic               issue_pad,
    output logic [COUNT_W-1:0] pop_index,             // sample number within the burst
    output logic               pop_last
);

  localparam int unsigned SLOTS = SLOTS_PER_PIPE;
  localparam int COOL_W = $clog2(LOOP_ISSUE_CYCLES);
  localparam logic [COOL_W-1:0] COOL_START = COOL_W'(LOOP_ISSUE_CYCLES - 1);

  logic [SLOTS_PER_PIPE-1:0][COUNT_W-1:0] issued_q;
  logic [SLOTS_PER_PIPE-1:0][COUNT_W-1:0] total_q;
  logic [SLOTS_PER_PIPE-1:0][COOL_W-1:0] cool_q;
  logic [SLOTS_PER_PIPE-1:0] ended_q;  // feed over, remaining symbols are padded
  logic [SLOTS_PER_PIPE-1:0] done_q;  // every sample issued, issued_q equal to total_q
  logic [SLOTS_PER_PIPE-1:0] pop_eligible;
  logic [SLOTS_PER_PIPE-1:0] pad_eligible;
  logic [SLOTS_PER_PIPE-1:0] eligible;
  logic [SLOT_W-1:0] rr_next_q;
  logic [SLOT_W-1:0] grant_slot;
  logic grant;
  logic grant_pad;
  logic [COUNT_W-1:0] grant_index;
  logic found;
  logic [SLOT_W-1:0] candidate;
  logic [SLOTS_PER_PIPE-1:0][COUNT_W-1:0] next_index;  // issued_q after the slot's next issue
  logic [SLOTS_PER_PIPE-1:0] ends_next;  // the slot's next issue is its last

  // ELIGIBILITY AND ROUND ROBIN
  // Pops go ahead of padding, so an ended context never delays a live one.
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      pop_eligible[s] = mf_engine_ready[s] && !ended_q[s] && !done_q[s] && (cool_q[s] == '0);
      pad_eligible[s] = ended_q[s] && !done_q[s] && (cool_q[s] == '0);
    end
    eligible = (|pop_eligible) ? pop_eligible : pad_eligible;
    grant = |eligible;
    grant_slot = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      candidate = rr_next_q + SLOT_W'(i);
      if (!found && eligible[candidate]) begin
        grant_slot = candidate;
        found = 1'b1;
      end
    end
  end

  // Padding moves straight to the next on-time sample, one symbol per issue. The next count and
  // the last flag are worked out for every slot ahead of the grant, which keeps the count's
  // adder and compare off the grant path.
  always_comb begin
    grant_pad   = ended_q[grant_slot];
    grant_index = issued_q[grant_slot];
    if (grant_pad) grant_index[0] = 1'b1;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      next_index[s] = {issued_q[s][COUNT_W-1:1], issued_q[s][0] | ended_q[s]} + 1'b1;
      ends_next[s]  = next_index[s] == total_q[s];
    end
  end

  // PER-CONTEXT COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      total_q <= '0;
      cool_q <= '0;
      ended_q <= '0;
      done_q <= '1;
      rr_next_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (grant && grant_slot == SLOT_W'(s)) begin
          cool_q[s] <= COOL_START;
        end else if (cool_q[s] != '0) begin
          cool_q[s] <= cool_q[s] - 1'b1;
        end
        if (load_valid && load_slot == SLOT_W'(s)) begin
          issued_q[s] <= '0;
          total_q[s]  <= load_total;
          ended_q[s]  <= 1'b0;
          done_q[s]   <= load_total == '0;
        end else if (stop_valid && stop_slot == SLOT_W'(s)) begin
          issued_q[s] <= '0;
          total_q[s]  <= '0;
          ended_q[s]  <= 1'b0;
          done_q[s]   <= 1'b1;
        end else begin
          if (grant && grant_slot == SLOT_W'(s)) begin
            issued_q[s] <= next_index[s];
            done_q[s]   <= ends_next[s];
          end
          if (feed_end_valid && feed_end_slot == SLOT_W'(s)) ended_q[s] <= 1'b1;
        end
      end
      if (grant) rr_next_q <= grant_slot + 1'b1;
    end
  end

  // REGISTERED ISSUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_mf_pop_valid <= 1'b0;
      engine_mf_pop_slot <= '0;
      issue_valid <= 1'b0;
      issue_pad <= 1'b0;
      pop_index <= '0;
      pop_last <= 1'b0;
    end else begin
      engine_mf_pop_valid <= grant && !grant_pad;
      issue_valid <= grant;
      if (grant) begin
        engine_mf_pop_slot <= grant_slot;
        issue_pad <= grant_pad;
        pop_index <= grant_index;
        pop_last <= ends_next[grant_slot];
      end
    end
  end

endmodule
