jh_tbg_table_pkg.sv
jh_tbg_bits.sv
jh_tbg_symbols.sv
jh_tbg_shaper.sv
jh_tbg_ber.sv
jh_tbg.sv
jh_tbg_checker.sv
jh_tbg_shaper_checker.sv
