rtl/lgm_pkg.sv
rtl/ingest/lgm_front_pkg.sv
rtl/common/lgm_cmul.sv
rtl/common/lgm_add_tree.sv
rtl/common/lgm_sign_count.sv
rtl/common/lgm_normalize.sv
rtl/common/lgm_ru_lookup.sv
rtl/ingest/lgm_ingest_scale_rom.sv
rtl/ingest/lgm_ingest_setup.sv
rtl/ingest/lgm_ingest_bg.sv
rtl/ingest/lgm_ingest.sv
rtl/gram/lgm_gram_split_sum.sv
rtl/gram/lgm_gram_diag.sv
rtl/gram/lgm_gram_block.sv
rtl/gram/lgm_gram.sv
