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
  // Each LLR group and Es/N0 reading carries the rounding rule's value, which must match
  // exactly, and the exact value of the specification's forms, which must be met within one
  // step.
  typedef struct {
    int ctx;
    int first;
    int last;
    int modulation;
    int count;
    int rule[4];
    int exact[4];
  } llr_t;
  typedef struct {
    int  ctx;
    int  modulation;
    int  rule;
    bit  has_exact;
    real exact;
  } esn0_t;
  llr_t  exp_llr [NUM_LANES][$];
  esn0_t exp_esn0[NUM_LANES][$];
  int errors = 0, groups_checked = 0, esn0_checked = 0, esn0_rule_only = 0;
  int llr_checked[3] = '{0, 0, 0};
  int llr_exact[3] = '{0, 0, 0};
  real esn0_worst[3] = '{0.0, 0.0, 0.0};
  bit ignore_outputs = 0;  // outputs of a burst cut by the reset
  int resets = 0;

  initial begin
    int fd, n, lane;
    string exact_text;
    llr_t  l;
    esn0_t e;
    fd = $fopen("llr.txt", "r");
    if (fd == 0) $fatal(1, "llr.txt missing");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          lane,
          l.ctx,
          l.first,
          l.last,
          l.modulation,
          l.count,
          l.rule[0],
          l.rule[1],
          l.rule[2],
          l.rule[3],
          l.exact[0],
          l.exact[1],
          l.exact[2],
          l.exact[3]
      );
      if (n == 14) exp_llr[lane].push_back(l);
      else if (n > 0) $fatal(1, "bad line in llr.txt");
    end
    $fclose(fd);
    fd = $fopen("esn0.txt", "r");
    if (fd == 0) $fatal(1, "esn0.txt missing");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%d %d %d %d %s\n", lane, e.ctx, e.modulation, e.rule, exact_text);
      if (n == 5) begin
        e.has_exact = exact_text != "none";
        e.exact = e.has_exact ? exact_text.atoreal() : 0.0;
        exp_esn0[lane].push_back(e);
      end else if (n > 0) $fatal(1, "bad line in esn0.txt");
    end
    $fclose(fd);
  end

  function automatic int sext(logic [LLR_W-1:0] value);
    return int'(signed'(value));
  endfunction

  function automatic real distance(real a, real b);
    return a > b ? a - b : b - a;
  endfunction

  // OUTPUT CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (out_valid[lane] && !ignore_outputs) begin
          llr_t want;
          int   got  [4];
          if (exp_llr[lane].size() == 0) begin
            errors++;
            $error("lane %0d: unexpected LLR group", lane);
          end else begin
            want = exp_llr[lane].pop_front();
            groups_checked++;
            if (int'(out_llr[lane].ctx) != want.ctx || int'(out_llr[lane].first) != want.first
                || int'(out_llr[lane].last) != want.last || int'(out_llr[lane].count) != want.count)
                begin
              errors++;
              $error(
                  "lane %0d: group ctx %0d first %0d last %0d count %0d, expected %0d %0d %0d %0d",
                  lane, out_llr[lane].ctx, out_llr[lane].first, out_llr[lane].last,
                  out_llr[lane].count, want.ctx, want.first, want.last, want.count);
            end
            for (int i = 0; i < 4; i++) begin
              got[i] = sext(out_llr[lane].llr[i]);
              if (got[i] != want.rule[i]) begin
                errors++;
                $error("lane %0d ctx %0d modulation %0d: LLR %0d is %0d, the rule gives %0d", lane,
                       want.ctx, want.modulation, i, got[i], want.rule[i]);
              end
              if (got[i] - want.exact[i] > 1 || want.exact[i] - got[i] > 1) begin
                errors++;
                $error("lane %0d ctx %0d modulation %0d: LLR %0d is %0d, exactly %0d", lane,
                       want.ctx, want.modulation, i, got[i], want.exact[i]);
              end
              if (i < want.count) begin
                llr_checked[want.modulation]++;
                if (got[i] == want.exact[i]) llr_exact[want.modulation]++;
              end
            end
          end
        end
        if (end_valid[lane] && !ignore_outputs) begin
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
            end
            if (got != want.rule) begin
              errors++;
              $error("lane %0d ctx %0d modulation %0d: Es/N0 %0d, the rule gives %0d", lane,
                     want.ctx, want.modulation, got, want.rule);
            end
            if (!want.has_exact) begin
              esn0_rule_only++;
            end else begin
              if (distance(real'(got), want.exact) > esn0_worst[want.modulation])
                esn0_worst[want.modulation] = distance(real'(got), want.exact);
              if (got - $floor(want.exact + 0.5) > 1 || $floor(want.exact + 0.5) - got > 1) begin
                errors++;
                $error("lane %0d ctx %0d modulation %0d: Es/N0 %0d, exactly %0.3f", lane, want.ctx,
                       want.modulation, got, want.exact);
              end
            end
          end
        end
      end
    end
  end

  // STIMULUS
  initial begin
    int fd, n, pipe, ctx, first, last, re, im, mant, exponent, modulation;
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
          n = $fscanf(fd, "%d %d", ctx, modulation);
          arm_valid = 1'b1;
          arm.ctx = CTX_W'(ctx);
          arm.entry.modulation = jh_mod_e'(modulation);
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
        "I": ignore_outputs = 1;
        "R": begin
          // Reset for four cycles; the next lines drive the first cycle after it.
          @(negedge clk);
          sym_valid = '0;
          acq_valid = 1'b0;
          arm_valid = 1'b0;
          rst_n = 1'b0;
          repeat (4) @(negedge clk);
          if (out_valid != '0 || end_valid != '0) begin
            errors++;
            $error("outputs valid in reset");
          end
          rst_n = 1'b1;
          ignore_outputs = 0;
          resets++;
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
    for (int m = 0; m < 3; m++) begin
      $display(
          "modulation %0d: %0d LLRs, %0d equal to the exact value; Es/N0 at most %0.3f steps from the exact value",
          m, llr_checked[m], llr_exact[m], esn0_worst[m]);
      if (llr_checked[m] < 20000) begin
        errors++;
        $error("modulation %0d: too few LLRs checked", m);
      end
      if (llr_exact[m] * 100 < llr_checked[m] * 95) begin
        errors++;
        $error("modulation %0d: fewer than 95%% of the LLRs equal to the exact value", m);
      end
    end
    $display("%0d groups, %0d Es/N0 readings (%0d with a noise term of zero)", groups_checked,
             esn0_checked, esn0_rule_only);
    if (resets != 1) begin
      errors++;
      $error("reset phase not run");
    end
    if (esn0_checked < 150) begin
      errors++;
      $error("too few Es/N0 readings checked");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
