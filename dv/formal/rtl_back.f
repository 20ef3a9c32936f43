lgm_pkg.sv
lgm_back_pkg.sv
lgm_eq_pkg.sv
lgm_cmul.sv
lgm_add_tree.sv
lgm_ram_1r1w.sv
lgm_fifo.sv
lgm_eq_chain.sv
lgm_eq_stream.sv
lgm_eq.sv
lgm_demap_metric.sv
lgm_demap_llr.sv
lgm_demap_stream.sv
lgm_sign_count.sv
lgm_normalize.sv
lgm_recip.sv
lgm_demap_summary.sv
lgm_demap_out.sv
lgm_demap.sv
lgm_macro_regfile.sv
fakeregfile_64x64.sv
