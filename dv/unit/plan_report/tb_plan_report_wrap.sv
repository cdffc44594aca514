// Plan-and-report testbench with the timebase started just below its wrap.
module tb_plan_report_wrap;

  tb_plan_report #(.TICK_RESET(48'hFFFF_FFFF_63C0)) u_tb ();

endmodule
