// Testbench of the demapper against the model's LLRs and Es/N0.
`timescale 1ns / 1ps
module tb_demap;
  import jh_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [NUM_PIPES-1:0] sym_valid = '0;
  jh_symbol_t [NUM_PIPES-1:0] symbol = '0;
  logic acq_valid = 1'b0;
  jh_acq_result_t acq = '0;
  logic arm_valid = 1'b0;
  jh_arm_t arm = '0;
  logic [NUM_LANES-1:0] out_valid;
  jh_llr_group_t [NUM_LANES-1:0] out_llr;
  logic [NUM_LANES-1:0] end_valid;
  jh_demap_end_t [NUM_LANES-1:0] end_esn0;

  jh_demap dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .loops_demap_valid (sym_valid),
      .loops_demap_symbol(symbol),
      .acq_all_valid     (acq_valid),
      .acq_all_result    (acq),
      .plan_all_arm_valid(arm_valid),
      .plan_all_arm      (arm),
      .demap_out_valid   (out_valid),
      .demap_out_llr     (out_llr),
      .demap_report_valid(end_valid),
      .demap_report_end  (end_esn0)
  );

  // EXPECTED VALUES
  typedef struct {
    int ctx;
    int first;
    int last;
    int llr0;
    int llr1;
  } llr_t;
  typedef struct {
    int ctx;
    int esn0;
  } esn0_t;
  llr_t  exp_llr [NUM_LANES][$];
  esn0_t exp_esn0[NUM_LANES][$];
  int errors = 0, llr_checked = 0, llr_exact = 0, esn0_checked = 0, esn0_exact = 0;
  int llr_off_by_one = 0;

  initial begin
    int fd, n, lane;
    llr_t  l;
    esn0_t e;
    fd = $fopen("llr.txt", "r");
    if (fd == 0) $fatal(1, "llr.txt missing");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%d %d %d %d %d %d\n", lane, l.ctx, l.first, l.last, l.llr0, l.llr1);
      if (n == 6) exp_llr[lane].push_back(l);
    end
    $fclose(fd);
    fd = $fopen("esn0.txt", "r");
    if (fd == 0) $fatal(1, "esn0.txt missing");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%d %d %d\n", lane, e.ctx, e.esn0);
      if (n == 3) exp_esn0[lane].push_back(e);
    end
    $fclose(fd);
  end

  function automatic int sext(logic [LLR_W-1:0] value);
    return int'(signed'(value));
  endfunction

  // OUTPUT CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (out_valid[lane]) begin
          llr_t want;
          int got0, got1;
          if (exp_llr[lane].size() == 0) begin
            errors++;
            $error("lane %0d: unexpected LLR group", lane);
          end else begin
            want = exp_llr[lane].pop_front();
            got0 = sext(out_llr[lane].llr[0]);
            got1 = sext(out_llr[lane].llr[1]);
            llr_checked++;
            if (int'(out_llr[lane].ctx) != want.ctx || int'(out_llr[lane].first) != want.first
                || int'(out_llr[lane].last) != want.last || out_llr[lane].count != 3'd2
                || out_llr[lane].llr[2] != '0 || out_llr[lane].llr[3] != '0) begin
              errors++;
              $error("lane %0d: group ctx %0d first %0d last %0d, expected ctx %0d %0d %0d", lane,
                     out_llr[lane].ctx, out_llr[lane].first, out_llr[lane].last, want.ctx,
                     want.first, want.last);
            end
            if (got0 == want.llr0 && got1 == want.llr1) llr_exact++;
            else if (got0 - want.llr0 <= 1 && want.llr0 - got0 <= 1 && got1 - want.llr1 <= 1
                     && want.llr1 - got1 <= 1)
              llr_off_by_one++;
            else begin
              errors++;
              $error("lane %0d ctx %0d: LLRs %0d %0d, expected %0d %0d", lane, want.ctx, got0,
                     got1, want.llr0, want.llr1);
            end
          end
        end
        if (end_valid[lane]) begin
          esn0_t want;
          int got;
          if (exp_esn0[lane].size() == 0) begin
            errors++;
            $error("lane %0d: unexpected Es/N0", lane);
          end else begin
            want = exp_esn0[lane].pop_front();
            got  = int'(end_esn0[lane].esn0);
            esn0_checked++;
            if (int'(end_esn0[lane].ctx) != want.ctx) begin
              errors++;
              $error("lane %0d: Es/N0 for ctx %0d, expected ctx %0d", lane, end_esn0[lane].ctx,
                     want.ctx);
            end else if (got == want.esn0) esn0_exact++;
            else if (got - want.esn0 > 1 || want.esn0 - got > 1) begin
              errors++;
              $error("lane %0d ctx %0d: Es/N0 %0d, expected %0d", lane, want.ctx, got, want.esn0);
            end
          end
        end
      end
    end
  end

  // STIMULUS
  initial begin
    int fd, n, pipe, ctx, first, last, re, im, mant, exponent;
    string kind;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fd = $fopen("stim.txt", "r");
    if (fd == 0) $fatal(1, "stim.txt missing");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%s", kind);
      if (n != 1) break;
      case (kind)
        "A": begin
          n = $fscanf(fd, "%d", ctx);
          arm_valid = 1'b1;
          arm.ctx = CTX_W'(ctx);
          arm.entry.modulation = MOD_QPSK;
        end
        "Q": begin
          n = $fscanf(fd, "%d %d %d", ctx, mant, exponent);
          acq_valid = 1'b1;
          acq.ctx = CTX_W'(ctx);
          acq.noise.mant = UF_MANT_W'(mant);
          acq.noise.exponent = UF_EXP_W'(exponent);
        end
        "S": begin
          n = $fscanf(fd, "%d %d %d %d %d %d", pipe, ctx, first, last, re, im);
          sym_valid[pipe] = 1'b1;
          symbol[pipe].ctx = CTX_W'(ctx);
          symbol[pipe].first = first[0];
          symbol[pipe].last = last[0];
          symbol[pipe].data.re = SYM_W'(re);
          symbol[pipe].data.im = SYM_W'(im);
        end
        "C": begin
          @(negedge clk);
          sym_valid = '0;
          symbol = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          acq_valid = 1'b0;
          arm_valid = 1'b0;
        end
        default: $fatal(1, "bad stimulus line %s", kind);
      endcase
    end
    $fclose(fd);
    repeat (40) @(negedge clk);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (exp_llr[lane].size() != 0 || exp_esn0[lane].size() != 0) begin
        errors++;
        $error("lane %0d: %0d groups and %0d Es/N0 values never came", lane, exp_llr[lane].size(),
               exp_esn0[lane].size());
      end
    end
    $display("%0d groups, %0d exact, %0d within one step; %0d Es/N0, %0d exact", llr_checked,
             llr_exact, llr_off_by_one, esn0_checked, esn0_exact);
    if (llr_checked < 10000 || esn0_checked < 100) begin
      errors++;
      $error("too few results checked");
    end
    if (llr_exact * 100 < llr_checked * 95) begin
      errors++;
      $error("fewer than 95%% of the LLR groups exact");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
