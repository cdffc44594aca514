rtl/jh_pkg.sv
rtl/lib/jh_rst_sync.sv
rtl/host/jh_host_cfg_copy.sv
rtl/host/jh_host.sv
rtl/host/jh_host_checker.sv
dv/unit/host/tb_host.sv
