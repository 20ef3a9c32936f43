// Waivers for linting the inversion unit on its own
`verilator_config
// The shared package holds constants of every unit, and only the full top uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/lgm_pkg.sv"
