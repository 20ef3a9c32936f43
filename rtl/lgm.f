rtl/lgm_pkg.sv
rtl/ingest/lgm_front_pkg.sv
rtl/eq/lgm_back_pkg.sv
rtl/common/lgm_rst_sync.sv
rtl/csr/lgm_csr.sv
rtl/seq/lgm_seq.sv
rtl/wbuf/lgm_wbuf.sv
rtl/ingest/lgm_ingest.sv
rtl/gram/lgm_gram.sv
rtl/inv/lgm_inv4.sv
rtl/wgen/lgm_wgen.sv
rtl/track/lgm_track.sv
rtl/eq/lgm_eq.sv
rtl/demap/lgm_demap.sv
rtl/lgm_top.sv
