[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 8
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top out_reader_harness jh_pkg.sv jh_out_pkg.sv jh_out_reader.sv out_reader_harness.sv
prep -top out_reader_harness

[files]
../../rtl/jh_pkg.sv
../../rtl/out/jh_out_pkg.sv
../../rtl/out/jh_out_reader.sv
out_reader_harness.sv
