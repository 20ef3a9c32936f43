`verilator_config

// The reset synchronizer's flops are clocked by clk and reset by the raw rst_ni on purpose
lint_off -rule SYNCASYNCNET -file "*rtl/common/lgm_rst_sync.sv"

// Package constants are shared by every build, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"
