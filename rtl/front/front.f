jh_front_tables_pkg.sv
jh_front.sv
jh_front_agc.sv
jh_front_comp.sv
jh_front_checker.sv
