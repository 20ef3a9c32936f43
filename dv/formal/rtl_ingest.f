lgm_pkg.sv
lgm_front_pkg.sv
lgm_sign_count.sv
lgm_normalize.sv
lgm_ru_lookup.sv
lgm_ingest_scale_rom.sv
lgm_ingest_setup.sv
lgm_ingest_bg.sv
lgm_ingest.sv
