// Page reservation at each arm, against the free count and the pages given back.
module jh_out_reserve
  import jh_pkg::*;
  import jh_out_pkg::*;
#(
    parameter int NUM_PAGES = OUT_PAGES  // smaller only in unit tests
) (
    input logic clk,
    input logic rst_n,

    // Broadcast command, of which the reservation takes a few fields.
    input logic plan_all_arm_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_arm_t plan_all_arm,
    /* verilator lint_on UNUSEDSIGNAL */

    input out_return_t writer_reserve_return,
    input logic        reader_reserve_free,

    output logic       reserve_writer_valid,
    output out_grant_t reserve_writer_grant,

    output logic                     out_report_valid,
    output jh_reserve_t              out_report_reserve,
    output logic        [FREE_W-1:0] reserve_status_free
);

  localparam int PAGE_LLR_SHIFT = 10;  // 64 words of 16 LLRs

  // ARM: PAGES NEEDED
  // A packet holds (length - 64) x m LLRs. The preamble's share comes off the rounding
  // constant, (length x m + 1023 - 64 m) >> 10, so no subtractor sits in front of the sum.
  localparam int PAGE_ROUND = (1 << PAGE_LLR_SHIFT) - 1;

  logic [LLR_COUNT_W-1:0] arm_length;
  logic [LLR_COUNT_W-1:0] arm_llrs_rounded;
  logic arm_a_valid_q;
  logic [CTX_W-1:0] arm_a_ctx_q;
  logic [USED_W-1:0] arm_a_need_q;

  assign arm_length = LLR_COUNT_W'(plan_all_arm.entry.length);

  always_comb begin
    if (plan_all_arm.entry.modulation == MOD_8PSK) begin
      arm_llrs_rounded = (arm_length << 1) + arm_length
          + LLR_COUNT_W'(unsigned'(PAGE_ROUND - 3 * PREAMBLE_LEN));
    end else if (plan_all_arm.entry.modulation == MOD_16QAM) begin
      arm_llrs_rounded = (arm_length << 2) + LLR_COUNT_W'(unsigned'(PAGE_ROUND - 4 * PREAMBLE_LEN));
    end else begin
      arm_llrs_rounded = (arm_length << 1) + LLR_COUNT_W'(unsigned'(PAGE_ROUND - 2 * PREAMBLE_LEN));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_a_valid_q <= 1'b0;
      arm_a_ctx_q   <= '0;
      arm_a_need_q  <= '0;
    end else begin
      arm_a_valid_q <= plan_all_arm_valid;
      if (plan_all_arm_valid) begin
        arm_a_ctx_q  <= plan_all_arm.ctx;
        arm_a_need_q <= USED_W'(arm_llrs_rounded >> PAGE_LLR_SHIFT);
      end
    end
  end

  // RETURNED PAGES
  logic [1:0][7:0] miss_half_q;  // misses of pipes 0 to 3 and 4 to 7
  logic reader_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_half_q   <= '0;
      reader_free_q <= 1'b0;
    end else begin
      miss_half_q[0] <= (8'(writer_reserve_return.miss[0]) + 8'(writer_reserve_return.miss[1]))
          + (8'(writer_reserve_return.miss[2]) + 8'(writer_reserve_return.miss[3]));
      miss_half_q[1] <= (8'(writer_reserve_return.miss[4]) + 8'(writer_reserve_return.miss[5]))
          + (8'(writer_reserve_return.miss[6]) + 8'(writer_reserve_return.miss[7]));
      reader_free_q <= reader_reserve_free;
    end
  end

  // RESERVATION
  // Releases are summed a cycle ahead, and the sum joins the free count in
  // the cycle a reservation is checked, so a release counts first.
  logic [FREE_W-1:0] free_q;
  logic [FREE_W-1:0] release_q;
  logic [FREE_W-1:0] free_avail;
  logic reserve_ok;

  assign free_avail = free_q + release_q;
  assign reserve_ok = FREE_W'(arm_a_need_q) <= free_avail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q             <= FREE_W'(unsigned'(NUM_PAGES));
      release_q          <= '0;
      out_report_valid   <= 1'b0;
      out_report_reserve <= '0;
    end else begin
      // The freed page rides in as a carry, so this stays two adders deep.
      release_q <= (FREE_W'(miss_half_q[0]) + FREE_W'(miss_half_q[1]))
          + (FREE_W'(writer_reserve_return.done) + FREE_W'(writer_reserve_return.sweep)
          + FREE_W'(reader_free_q));
      free_q <= free_avail - ((arm_a_valid_q && reserve_ok) ? FREE_W'(arm_a_need_q) : '0);
      out_report_valid <= arm_a_valid_q;
      if (arm_a_valid_q) begin
        out_report_reserve.ctx     <= arm_a_ctx_q;
        out_report_reserve.dropped <= !reserve_ok;
      end
    end
  end

  // GRANT
  assign reserve_writer_valid = arm_a_valid_q;
  assign reserve_status_free  = free_q;

  always_comb begin
    reserve_writer_grant.ctx  = arm_a_ctx_q;
    reserve_writer_grant.need = arm_a_need_q;
    reserve_writer_grant.ok   = reserve_ok;
  end

endmodule
