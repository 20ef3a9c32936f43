rtl/common/lgm_rst_sync.sv
rtl/common/lgm_cmul.sv
rtl/common/lgm_add_tree.sv
rtl/common/lgm_sign_count.sv
rtl/common/lgm_normalize.sv
rtl/common/lgm_recip.sv
rtl/common/lgm_ru_lookup.sv
rtl/common/lgm_ram_1p.sv
rtl/common/lgm_ram_1r1w.sv
rtl/common/lgm_fifo.sv
