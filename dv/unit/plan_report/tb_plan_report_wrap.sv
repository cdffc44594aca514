// Plan-and-report testbench with the timebase started just below its wrap.
module tb_plan_report_wrap;

  tb_plan_report #(.TICK_RESET(48'hFFFF_FFFF_A240)) u_tb ();

endmodule
