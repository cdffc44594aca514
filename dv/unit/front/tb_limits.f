rtl/jh_pkg.sv
-F rtl/front/front.f
dv/unit/front/tb_front_limits.sv
