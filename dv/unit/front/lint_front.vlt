// Waivers for linting the front-end units on their own
`verilator_config
// The shared packages hold constants of every unit, and only the full top uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/lgm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ingest/lgm_front_pkg.sv"
