rtl/lgm_pkg.sv
rtl/common/lgm_cmul.sv
rtl/common/lgm_recip.sv
rtl/ingest/lgm_front_pkg.sv
rtl/wgen/lgm_wgen_pkg.sv
rtl/inv/lgm_inv_pkg.sv
rtl/inv/lgm_inv_delay.sv
rtl/common/lgm_ram_1r1w.sv
rtl/inv/lgm_inv_delay_ram.sv
rtl/macros/lgm_macro_regfile.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/common/lgm_sign_count.sv
rtl/inv/lgm_inv_norm.sv
rtl/inv/lgm_inv_kg_entry.sv
rtl/inv/lgm_inv_hp_part.sv
rtl/inv/lgm_inv_scale_entry.sv
rtl/inv/lgm_inv2_det.sv
rtl/inv/lgm_inv2.sv
rtl/inv/lgm_inv_kg.sv
rtl/inv/lgm_inv_hp.sv
rtl/inv/lgm_inv_sub.sv
rtl/inv/lgm_inv_cancel.sv
rtl/inv/lgm_inv_scale.sv
rtl/inv/lgm_inv_cond_tail.sv
rtl/inv/lgm_inv_cond.sv
rtl/inv/lgm_inv_block.sv
rtl/inv/lgm_inv4.sv
