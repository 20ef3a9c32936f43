dv/checkers/lgm_axis_checker.sv
dv/checkers/lgm_apb_checker.sv
dv/checkers/lgm_fifo_checker.sv
dv/checkers/lgm_seq_checker.sv
dv/checkers/lgm_wbuf_checker.sv
dv/checkers/lgm_ingest_checker.sv
dv/checkers/lgm_gram_checker.sv
dv/checkers/lgm_track_checker.sv
dv/checkers/lgm_track_residual_checker.sv
dv/checkers/lgm_track_cells_checker.sv
dv/checkers/lgm_inv_sub_checker.sv
dv/checkers/lgm_wgen_checker.sv
dv/checkers/lgm_eq_checker.sv
dv/checkers/lgm_demap_checker.sv
dv/checkers/lgm_demap_metric_checker.sv
dv/checkers/lgm_unit_binds.sv
dv/tb/lgm_tb_axis_if.sv
dv/tb/lgm_tb_apb_if.sv
dv/tb/lgm_tb_pkg.sv
dv/tb/lgm_tb_monitor.sv
dv/tb/lgm_tb_invariants.sv
dv/tb/lgm_tb_binds.sv
dv/tb/lgm_tb_top.sv
