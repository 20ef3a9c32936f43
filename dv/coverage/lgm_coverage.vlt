// Coverage build control
`verilator_config

// Leave the testbench and checker lines out of line coverage, because no figure counts them
// and they make the coverage builds larger. The cover points keep their coverage.
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/checkers/lgm_*_checker.sv"
coverage_off -file "*/dv/checkers/lgm_unit_binds.sv"
