// Plan-and-report testbench with a record store of 16 slots.
module tb_plan_report_slots;

  tb_plan_report #(.NUM_SLOTS(16)) u_tb ();

endmodule
