rtl/jh_pkg.sv
rtl/lib/jh_rst_sync.sv
rtl/host/jh_host_pkg.sv
rtl/host/jh_host_cfg_copy.sv
rtl/host/jh_host_axil.sv
rtl/host/jh_host_regs.sv
rtl/host/jh_host_refresh.sv
rtl/host/jh_host_tbg.sv
rtl/host/jh_host.sv
rtl/host/jh_host_checker.sv
dv/unit/host/tb_host.sv
