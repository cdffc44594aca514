`verilator_config
// The synchronizer output is the asynchronous reset of the flops it serves.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/jh_rst_sync.sv"
// Package constants name figures of the specification that not every build uses.
lint_off -rule UNUSEDPARAM -file "*rtl/jh_pkg.sv"
