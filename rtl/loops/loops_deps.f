../select/jh_select_pkg.sv
../select/jh_select_table_pkg.sv
../select/jh_select_nco.sv
../select/jh_select_rrc.sv
