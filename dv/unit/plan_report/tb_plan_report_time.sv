// Plan-and-report testbench with the host time offset changed every few cycles and host time checked.
module tb_plan_report_time;
  import jh_pkg::*;

  tb_plan_report u_tb ();

  localparam int HOLD = 40;  // cycles each offset is held
  localparam int SETTLE = 1;  // cycles after a change before host time is checked
  localparam int KINDS = 8;

  logic [TICK_W-1:0] offset = '0;
  logic [TICK_W-1:0] expected;
  int held = 0;
  int changes = 0;
  longint checks = 0;
  int failures = 0;

  // Host time wanted right after a change: across bit 31, across bit 32, across the 48-bit wrap,
  // behind the timebase (a negative offset), zero offset and random values.
  function automatic logic [TICK_W-1:0] next_offset(int kind, logic [TICK_W-1:0] now);
    case (kind)
      0: return TICK_W'(48'h0000_7FFF_FFF0) - now;
      1: return TICK_W'(48'h0000_FFFF_FFF0) - now;
      2: return TICK_W'(48'hFFFF_FFFF_FFF0) - now;
      3: return TICK_W'(48'h0000_0000_0010) - now;
      4: return '0;
      5: return TICK_W'(48'h8000_0000_0000);
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  // CHECK AND CHANGE
  // The offset changes at a falling edge and is checked from the next falling edge, in the first
  // whole cycle in which the plan's copy holds it.
  always @(negedge u_tb.clk) begin
    if (u_tb.rst_n) begin
      if (held >= SETTLE) begin
        expected = u_tb.tick + offset;
        checks++;
        if (u_tb.plan_status.time_now !== expected) begin
          failures++;
          if (failures <= 10)
            $error(
                "cycle %0d: host time %h with timebase %h and offset %h, expected %h",
                u_tb.cycle,
                u_tb.plan_status.time_now,
                u_tb.tick,
                offset,
                expected
            );
        end
      end
      held++;
      if (held == HOLD) begin
        offset = next_offset(changes % KINDS, u_tb.tick);
        u_tb.plan_cfg.time_offset = offset;
        changes++;
        held = 0;
      end
    end
  end

  final begin
    $display("host time: %0d offsets, %0d cycles checked, %0d wrong", changes, checks, failures);
    if (checks == 0) $error("host time was never checked");
  end

endmodule
