jh_out_pkg.sv
jh_out_fifo.sv
jh_out_pack.sv
jh_out_lanes.sv
jh_out_reserve.sv
jh_out_writer.sv
jh_out_store.sv
jh_out_done.sv
jh_out_reader.sv
jh_out.sv
jh_out_checker.sv
jh_out_pack_checker.sv
jh_out_reserve_checker.sv
jh_out_writer_checker.sv
jh_out_store_checker.sv
jh_out_done_checker.sv
