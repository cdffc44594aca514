// Bit-error count of the test burst from the soft-bit signs of the context that carries it.
module jh_tbg_ber
  import jh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tbg_ber_start,
    input logic tbg_ber_clear,
    input logic tbg_ber_abort,

    // The burst record, broadcast commands and soft-bit groups, of which the checker takes a
    // few fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_tbg_burst_t             tbg_ber_burst,
    input logic                      plan_all_arm_valid,
    input jh_arm_t                   plan_all_arm,
    input logic                      plan_all_release_valid,
    input logic          [CTX_W-1:0] plan_all_release_ctx,

    input logic          [NUM_LANES-1:0] demap_all_valid,
    input jh_llr_group_t [NUM_LANES-1:0] demap_all_llr,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                   chan_ber_valid,
    input logic [BIN_FRAME_W-1:0] chan_ber_frame,

    output logic             ber_tbg_checking,
    output logic             ber_tbg_checked,
    output logic             ber_tbg_no_context,
    output logic [CTX_W-1:0] ber_tbg_ctx,
    output logic [     31:0] ber_tbg_bits,
    output logic [     31:0] ber_tbg_errors
);

  localparam int LANE_W = 2;
  localparam int COUNT_W = 3;
  localparam int PAYLOAD_W = LEN_W + 2;  // B = m (N - 64), at most 16,128

  typedef enum logic [1:0] {
    IDLE,
    WAIT_ARM,
    FOLLOW
  } state_e;

  state_e state_q;

  // ARM MATCH
  // The aperture test is made one cycle after the arm, on registered fields.
  logic arm_valid_q;
  logic [CTX_W-1:0] arm_ctx_q;
  logic arm_bin_match_q;
  logic [TICK_W-1:0] arm_open_q;
  logic [TICK_W-1:0] arm_close_q;
  logic [TICK_W-1:0] since_open;
  logic [TICK_W-1:0] until_close;
  logic arm_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_q     <= 1'b0;
      arm_ctx_q       <= '0;
      arm_bin_match_q <= 1'b0;
      arm_open_q      <= '0;
      arm_close_q     <= '0;
    end else begin
      arm_valid_q <= plan_all_arm_valid && (state_q == WAIT_ARM) && !tbg_ber_start;
      if (plan_all_arm_valid) begin
        arm_ctx_q       <= plan_all_arm.ctx;
        arm_bin_match_q <= plan_all_arm.entry.bin == tbg_ber_burst.bin;
        arm_open_q      <= plan_all_arm.open_tick;
        arm_close_q     <= plan_all_arm.close_tick;
      end
    end
  end

  assign since_open = tbg_ber_burst.start_tick - arm_open_q;
  assign until_close = arm_close_q - tbg_ber_burst.start_tick;
  assign arm_match = arm_valid_q && arm_bin_match_q && !since_open[TICK_W-1]
      && !until_close[TICK_W-1];

  // START TICK REACHED
  // Every aperture that contains S is armed ARM_MIN_LEAD ticks before it opens, so no match
  // can come once a frame's newest sample is at or past S.
  logic [TICK_W-1:0] frame_past_start;
  logic start_reached;

  assign frame_past_start = {chan_ber_frame, 4'd0} - tbg_ber_burst.start_tick;
  assign start_reached = chan_ber_valid && !frame_past_start[TICK_W-1];

  // SOFT BITS OF THE FOLLOWED CONTEXT
  logic [CTX_W-1:0] ctx_q;
  logic [LANE_W-1:0] lane;
  logic group_valid;
  logic [COUNT_W-1:0] group_count;
  /* verilator lint_off UNUSEDSIGNAL */
  jh_llr_group_t group;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lane = ctx_q[CTX_W-1:CTX_W-LANE_W];
  assign group = demap_all_llr[lane];
  assign group_valid = (state_q == FOLLOW) && demap_all_valid[lane] && (group.ctx == ctx_q);

  // A group holds at most four LLRs.
  assign group_count = (group.count > COUNT_W'(unsigned'(MAX_BITS_PER_SYM))) ?
      COUNT_W'(unsigned'(MAX_BITS_PER_SYM)) : group.count;

  logic g_valid_q;
  logic g_last_q;
  logic [COUNT_W-1:0] g_count_q;
  logic [MAX_BITS_PER_SYM-1:0] g_signs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_valid_q <= 1'b0;
      g_last_q  <= 1'b0;
      g_count_q <= '0;
      g_signs_q <= '0;
    end else begin
      g_valid_q <= group_valid && !tbg_ber_abort && !tbg_ber_start;
      if (group_valid) begin
        g_last_q  <= group.last;
        g_count_q <= group_count;
        for (int i = 0; i < MAX_BITS_PER_SYM; i++) begin
          g_signs_q[i] <= group.llr[i][LLR_W-1];
        end
      end
    end
  end

  // EXPECTED BITS
  // The LLRs are compared as one stream of bits, however the demapper groups them, with
  // the payload as it was before the generator's flip.
  logic [MAX_BITS_PER_SYM-1:0] expected;
  logic [COUNT_W-1:0] expected_step;
  logic [PAYLOAD_W-1:0] payload_left_q;  // payload bits not yet compared
  logic [LEN_W-1:0] data_symbols;
  logic [2:0] bits_per_sym;
  logic [PAYLOAD_W-1:0] payload_bits;
  logic [MAX_BITS_PER_SYM-1:0] compared;
  logic [MAX_BITS_PER_SYM-1:0] wrong;
  logic [COUNT_W-1:0] wrong_count;

  jh_tbg_bits u_bits (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbg_bits_load   (tbg_ber_start),
      .tbg_bits_fixed  (tbg_ber_burst.fixed),
      .tbg_bits_pattern(tbg_ber_burst.pattern),
      .tbg_bits_flip   ('0),
      .tbg_bits_step   (expected_step),
      .bits_tbg_next   (expected)
  );

  assign expected_step = g_valid_q ? g_count_q : '0;
  assign data_symbols  = tbg_ber_burst.length - LEN_W'(unsigned'(PREAMBLE_LEN));

  assign bits_per_sym  = bits_per_symbol(tbg_ber_burst.modulation);
  assign payload_bits  = PAYLOAD_W'(data_symbols) * PAYLOAD_W'(bits_per_sym);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_left_q <= '0;
    end else if (tbg_ber_start) begin
      payload_left_q <= payload_bits;
    end else if (g_valid_q) begin
      payload_left_q <= (payload_left_q > PAYLOAD_W'(g_count_q)) ?
          payload_left_q - PAYLOAD_W'(g_count_q) : '0;
    end
  end

  // Soft bits past the end of the payload count as errors.
  always_comb begin
    wrong_count = '0;
    for (int i = 0; i < MAX_BITS_PER_SYM; i++) begin
      compared[i] = COUNT_W'(unsigned'(i)) < g_count_q;
      wrong[i] = compared[i] && ((PAYLOAD_W'(unsigned'(i)) >= payload_left_q)
          || (g_signs_q[i] != expected[i]));
      wrong_count = wrong_count + COUNT_W'(wrong[i]);
    end
  end

  // COUNTS AND STATE
  logic release_hit;
  assign release_hit = plan_all_release_valid && (plan_all_release_ctx == ctx_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= IDLE;
      ctx_q              <= '0;
      ber_tbg_checked    <= 1'b0;
      ber_tbg_no_context <= 1'b0;
      ber_tbg_bits       <= '0;
      ber_tbg_errors     <= '0;
    end else if (tbg_ber_abort) begin
      state_q <= IDLE;
    end else if (tbg_ber_clear || tbg_ber_start) begin
      state_q            <= tbg_ber_start ? WAIT_ARM : IDLE;
      ber_tbg_checked    <= 1'b0;
      ber_tbg_no_context <= 1'b0;
      ber_tbg_bits       <= '0;
      ber_tbg_errors     <= '0;
    end else begin
      case (state_q)
        WAIT_ARM: begin
          if (arm_match) begin
            state_q <= FOLLOW;
            ctx_q   <= arm_ctx_q;
          end else if (start_reached) begin
            state_q <= IDLE;
            ber_tbg_checked <= 1'b1;
            ber_tbg_no_context <= 1'b1;
          end
        end
        FOLLOW: begin
          if (g_valid_q) begin
            ber_tbg_bits   <= ber_tbg_bits + 32'(g_count_q);
            ber_tbg_errors <= ber_tbg_errors + 32'(wrong_count);
          end
          if ((g_valid_q && g_last_q) || release_hit) begin
            state_q         <= IDLE;
            ber_tbg_checked <= 1'b1;
          end
        end
        IDLE: state_q <= IDLE;
        default: state_q <= IDLE;
      endcase
    end
  end

  assign ber_tbg_checking = state_q != IDLE;
  assign ber_tbg_ctx = ctx_q;

endmodule
