-f rtl/macros.f
-f rtl/common.f
rtl/lgm_pkg.sv
rtl/eq/lgm_back_pkg.sv
rtl/eq/lgm_eq_pkg.sv
rtl/eq/lgm_eq_chain.sv
rtl/eq/lgm_eq_stream.sv
rtl/eq/lgm_eq.sv
rtl/demap/lgm_demap_out.sv
rtl/demap/lgm_demap_metric.sv
rtl/demap/lgm_demap_llr.sv
rtl/demap/lgm_demap_stream.sv
rtl/demap/lgm_demap_summary.sv
rtl/demap/lgm_demap.sv
