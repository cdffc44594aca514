jh_demap_recip_rom.sv
jh_demap_log_rom.sv
jh_demap_esn0.sv
jh_demap_lane.sv
jh_demap.sv
jh_demap_checker.sv
