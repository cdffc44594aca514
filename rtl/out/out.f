jh_out_pkg.sv
jh_out_fifo.sv
jh_out_pack.sv
jh_out_reader.sv
jh_out.sv
jh_out_checker.sv
jh_out_pack_checker.sv
