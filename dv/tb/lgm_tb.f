dv/checkers/lgm_axis_checker.sv
dv/checkers/lgm_apb_checker.sv
dv/tb/lgm_tb_axis_if.sv
dv/tb/lgm_tb_apb_if.sv
dv/tb/lgm_tb_pkg.sv
dv/tb/lgm_tb_monitor.sv
dv/tb/lgm_tb_binds.sv
dv/tb/lgm_tb_top.sv
