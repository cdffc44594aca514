// Plan banks behind the host window, with the entry-0 copies that start each walk.
module jh_plan_store
  import jh_pkg::*;
  import jh_plan_pkg::*;
#(
    parameter int NUM_ENTRIES = PLAN_ENTRIES,
    parameter int DURATION_SHIFT = 0,
    localparam int ADDR_W = $clog2(NUM_ENTRIES),
    localparam int IDX_W = PLAN_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // HOST WINDOW
    input  logic             host_plan_win_valid,
    input  jh_plan_win_req_t host_plan_win_req,
    output logic             plan_host_win_valid,
    output jh_plan_win_rsp_t plan_host_win_rsp,
    input  logic             win_protect,          // shadow pending or draining
    input  logic             host_bank,            // the bank the walk does not own

    // WALK
    input  logic                     engine_valid,
    input  logic                     engine_bank,
    input  logic        [ADDR_W-1:0] engine_addr,
    output logic                     commit_accept,
    output logic        [ IDX_W-1:0] commit_count,
    output walk_entry_t [       1:0] bank_entry,     // registered read of each bank
    output walk_entry_t [       1:0] first_entry,
    output logic        [       1:0] first_ready
);

  localparam int Y_W = 17;  // five times Y, Y below 8,216
  localparam int N333_W = 22;
  localparam int SUM_W = 38;
  localparam logic [IDX_W-1:0] ENTRIES_N = IDX_W'($unsigned(NUM_ENTRIES));
  localparam logic [Y_W-1:0] Y_THREE = Y_W'(3);
  localparam logic [Y_W-1:0] Y_FIVE = Y_W'(5);

  // WINDOW REQUEST
  logic win_read;
  logic win_write;
  logic win_commit;
  logic win_error;
  logic [IDX_W-1:0] win_count;
  logic [LEN_W-1:0] win_length;
  logic [RATE_W-1:0] win_rate;
  logic [Y_W-1:0] win_y3;
  logic [Y_W-1:0] win_y5;
  logic [N333_W-1:0] win_n333;

  assign win_read = host_plan_win_valid && !host_plan_win_req.commit && !host_plan_win_req.write;
  assign win_write = host_plan_win_valid && !host_plan_win_req.commit && host_plan_win_req.write;
  assign win_commit = host_plan_win_valid && host_plan_win_req.commit;
  assign win_count = host_plan_win_req.wdata[IDX_W-1:0];
  assign win_error = (win_write && win_protect) ||
      (win_commit && (win_protect || (win_count > ENTRIES_N)));

  // DURATION
  // floor((1000 N + 3 x 2^r - 1) / 3) is 333 N + floor(Y / 3) with Y = N + 3 x 2^r - 1, and
  // floor(Y / 3) is Y x 21,846 / 2^16 for Y below 2^15. 21,846 is 2 x 3 + 16 x 5 x 273, so
  // three and five times Y are formed here and the sum in the next stage.
  assign win_length = host_plan_win_req.wdata[LEN_W-1:0];
  assign win_rate = host_plan_win_req.wdata[17:16];
  assign win_y3 = (Y_W'(win_length) << 1) + Y_W'(win_length) + ((Y_THREE + (Y_THREE << 1)) << win_rate) -
      Y_THREE;
  assign win_y5 = (Y_W'(win_length) << 2) + Y_W'(win_length) + ((Y_THREE + (Y_THREE << 2)) << win_rate) -
      Y_FIVE;
  assign win_n333 = (N333_W'(win_length) << 8) + (N333_W'(win_length) << 6) +
      (N333_W'(win_length) << 3) + (N333_W'(win_length) << 2) + N333_W'(win_length);

  logic                   win1_valid_q;
  logic                   win1_read_q;
  logic                   win1_write_q;
  logic                   win1_commit_q;
  logic                   win1_error_q;
  logic [            1:0] win1_word_q;
  logic [     ADDR_W-1:0] win1_entry_q;
  logic [AXIL_DATA_W-1:0] win1_wdata_q;
  logic [        Y_W-1:0] win1_y3_q;
  logic [        Y_W-1:0] win1_y5_q;
  logic [     N333_W-1:0] win1_n333_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win1_valid_q  <= 1'b0;
      win1_read_q   <= 1'b0;
      win1_write_q  <= 1'b0;
      win1_commit_q <= 1'b0;
      win1_error_q  <= 1'b0;
      win1_word_q   <= '0;
      win1_entry_q  <= '0;
      win1_wdata_q  <= '0;
      win1_y3_q     <= '0;
      win1_y5_q     <= '0;
      win1_n333_q   <= '0;
    end else begin
      win1_valid_q  <= host_plan_win_valid;
      win1_read_q   <= win_read;
      win1_write_q  <= win_write && !win_error;
      win1_commit_q <= win_commit && !win_error;
      win1_error_q  <= win_error;
      if (host_plan_win_valid) begin
        win1_word_q  <= host_plan_win_req.addr[1:0];
        win1_entry_q <= host_plan_win_req.addr[ADDR_W+1:2];
        win1_wdata_q <= host_plan_win_req.wdata;
        win1_y3_q    <= win_y3;
        win1_y5_q    <= win_y5;
        win1_n333_q  <= win_n333;
      end
    end
  end

  // WINDOW ACCESS
  logic    [N333_W-1:0] win1_quotient;
  logic    [ DUR_W-1:0] win1_duration;
  fields_t              win1_fields;
  logic    [       2:0] win1_write_word;

  assign win1_quotient = N333_W'(((SUM_W'(win1_y3_q) << 1) + (SUM_W'(win1_y5_q) << 4) +
      (SUM_W'(win1_y5_q) << 8) + (SUM_W'(win1_y5_q) << 12) + (SUM_W'(win1_n333_q) << 16)) >> 16);
  assign win1_duration = DUR_W'((win1_quotient >> DURATION_SHIFT) >> win1_wdata_q[17:16]);

  always_comb begin
    win1_fields.bin = win1_wdata_q[28:24];
    win1_fields.modulation = jh_mod_e'(win1_wdata_q[21:20]);
    win1_fields.rate = jh_rate_e'(win1_wdata_q[17:16]);
    win1_fields.length = win1_wdata_q[LEN_W-1:0];
    win1_fields.duration = win1_duration;
  end

  always_comb begin
    win1_write_word = '0;
    if (win1_write_q && (win1_word_q != 2'd3)) begin
      win1_write_word[win1_word_q] = 1'b1;
    end
  end

  logic       win2_valid_q;
  logic       win2_read_q;
  logic       win2_commit_q;
  logic       win2_error_q;
  logic [1:0] win2_word_q;
  logic       win2_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win2_valid_q  <= 1'b0;
      win2_read_q   <= 1'b0;
      win2_commit_q <= 1'b0;
      win2_error_q  <= 1'b0;
      win2_word_q   <= '0;
      win2_bank_q   <= 1'b0;
    end else begin
      win2_valid_q  <= win1_valid_q;
      win2_read_q   <= win1_read_q;
      win2_commit_q <= win1_commit_q;
      win2_error_q  <= win1_error_q;
      if (win1_valid_q) begin
        win2_word_q <= win1_word_q;
        win2_bank_q <= host_bank;
      end
    end
  end

  // BANKS
  logic [1:0] engine_owns;
  logic [1:0][PLAN_TICK_W-1:0] bank_tick;
  logic [1:0][OFFSET_W-1:0] bank_offset;
  fields_t [1:0] bank_fields;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic host_access;
    logic bank_enable;
    logic [2:0] bank_write;
    logic [ADDR_W-1:0] bank_addr;

    assign engine_owns[b] = engine_valid && (engine_bank == 1'($unsigned(b)));
    assign host_access = win1_valid_q && (host_bank == 1'($unsigned(
        b
    ))) && (win1_read_q || win1_write_q || win1_commit_q);
    assign bank_enable = engine_owns[b] || host_access;
    assign bank_write = (!engine_owns[b] && host_access) ? win1_write_word : 3'b000;
    assign bank_addr = engine_owns[b] ? engine_addr : (win1_commit_q ? '0 : win1_entry_q);

    jh_plan_bank #(
        .NUM_ENTRIES(NUM_ENTRIES),
        .DUR_W      (DUR_W)
    ) u_bank (
        .clk         (clk),
        .enable      (bank_enable),
        .write_word  (bank_write),
        .addr        (bank_addr),
        .wdata_tick  (win1_wdata_q),
        .wdata_offset(win1_wdata_q),
        .wdata_fields(win1_fields),
        .rdata_tick  (bank_tick[b]),
        .rdata_offset(bank_offset[b]),
        .rdata_fields(bank_fields[b])
    );

    assign bank_entry[b].tick   = bank_tick[b];
    assign bank_entry[b].offset = $signed(bank_offset[b]);
    assign bank_entry[b].fields = bank_fields[b];
  end

  // WINDOW RESPONSE
  walk_entry_t win2_entry;

  assign win2_entry = bank_entry[win2_bank_q];
  assign plan_host_win_valid = win2_valid_q;

  always_comb begin
    plan_host_win_rsp = '0;
    plan_host_win_rsp.error = win2_error_q;
    if (win2_read_q) begin
      case (win2_word_q)
        2'd0: plan_host_win_rsp.rdata = win2_entry.tick;
        2'd1: plan_host_win_rsp.rdata = $unsigned(win2_entry.offset);
        2'd2: begin
          plan_host_win_rsp.rdata[28:24] = win2_entry.fields.bin;
          plan_host_win_rsp.rdata[21:20] = win2_entry.fields.modulation;
          plan_host_win_rsp.rdata[17:16] = win2_entry.fields.rate;
          plan_host_win_rsp.rdata[LEN_W-1:0] = win2_entry.fields.length;
        end
        default: plan_host_win_rsp.rdata = '0;
      endcase
    end
  end

  // FIRST ENTRY OF EACH BANK
  logic [1:0] first_valid_q;
  walk_entry_t [1:0] first_q;
  // Entry 0 is read at commit, so a walk can examine it in its first cycle.
  logic [1:0] first_land;

  assign first_land[0] = win2_commit_q && !win2_bank_q;
  assign first_land[1] = win2_commit_q && win2_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (win1_commit_q && (host_bank == 1'($unsigned(b)))) begin
          first_valid_q[b] <= 1'b0;
        end else if (first_land[b]) begin
          first_valid_q[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (first_land[b]) begin
        first_q[b] <= bank_entry[b];
      end
    end
  end


  // COMMIT
  assign commit_accept = win_commit && !win_error;
  assign commit_count  = win_count;

  for (genvar b = 0; b < 2; b++) begin : g_first
    assign first_entry[b] = first_valid_q[b] ? first_q[b] : bank_entry[b];
    assign first_ready[b] = first_valid_q[b] || first_land[b];
  end

endmodule
