// Soft-bit buffer testbench at 32 pages, so reservations run out.
`timescale 1ns / 1ps
module tb_out_small;
  tb_out #(.NUM_PAGES(32)) u_tb ();
endmodule
