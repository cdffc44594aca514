rtl/jh_pkg.sv
-F rtl/acq/acq.f
dv/unit/acq/tb_acq.sv
