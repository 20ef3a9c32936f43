// Waivers for linting the inversion unit on its own
`verilator_config
// The shared packages hold constants of every unit, and only the full top uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/lgm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/*/lgm_*_pkg.sv"
