// Passes only when the reference model's own checks have written a passing verdict.
module jh_model_check_tb;

  string outdir;
  string line;
  int fd;
  int checks;
  int failures;

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    fd = $fopen({outdir, "/model_check.result"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no model check verdict in %s", outdir);
      $finish;
    end

    // VERDICT LINE
    checks = 0;
    failures = -1;
    if ($fgets(line, fd) == 0 || $sscanf(line, "checks %d failures %d", checks, failures) != 2) begin
      $display("TEST FAILED: unreadable verdict: %s", line);
    end else if (checks == 0 || failures != 0) begin
      $display("TEST FAILED: %0d of %0d model checks failed", failures, checks);
    end else begin
      $display("TEST PASSED: %0d model checks", checks);
    end
    $fclose(fd);
    $finish;
  end

endmodule
