`verilator_config
// Package constants serve every unit, so a single unit leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/lgm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/eq/lgm_back_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/eq/lgm_eq_pkg.sv"
