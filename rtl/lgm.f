rtl/lgm_pkg.sv
rtl/csr/lgm_regs_pkg.sv
rtl/ingest/lgm_front_pkg.sv
rtl/inv/lgm_inv_pkg.sv
rtl/wgen/lgm_wgen_pkg.sv
rtl/eq/lgm_back_pkg.sv
rtl/eq/lgm_eq_pkg.sv
rtl/seq/lgm_seq_pkg.sv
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
rtl/csr/lgm_csr.sv
rtl/seq/lgm_seq_desc.sv
rtl/seq/lgm_seq_data.sv
rtl/seq/lgm_seq_issue.sv
rtl/seq/lgm_seq_bank.sv
rtl/seq/lgm_seq_bind.sv
rtl/seq/lgm_seq_snap.sv
rtl/seq/lgm_seq_tables.sv
rtl/seq/lgm_seq_ctx.sv
rtl/seq/lgm_seq.sv
rtl/wbuf/lgm_wbuf.sv
rtl/ingest/lgm_ingest_scale_rom.sv
rtl/ingest/lgm_ingest_setup.sv
rtl/ingest/lgm_ingest_bg.sv
rtl/ingest/lgm_ingest.sv
rtl/gram/lgm_gram_split_sum.sv
rtl/gram/lgm_gram_diag.sv
rtl/gram/lgm_gram_block.sv
rtl/gram/lgm_gram.sv
rtl/inv/lgm_inv_norm.sv
rtl/inv/lgm_inv_kg_entry.sv
rtl/inv/lgm_inv_hp_part.sv
rtl/inv/lgm_inv_scale_entry.sv
rtl/inv/lgm_inv2_det.sv
rtl/inv/lgm_inv_hp.sv
rtl/inv/lgm_inv_kg.sv
rtl/inv/lgm_inv_sub.sv
rtl/inv/lgm_inv_cancel.sv
rtl/inv/lgm_inv_scale.sv
rtl/inv/lgm_inv_delay.sv
rtl/inv/lgm_inv_delay_ram.sv
rtl/inv/lgm_inv_cond_tail.sv
rtl/inv/lgm_inv_cond.sv
rtl/inv/lgm_inv2.sv
rtl/inv/lgm_inv_block.sv
rtl/inv/lgm_inv4.sv
rtl/wgen/lgm_wgen_stream.sv
rtl/wgen/lgm_wgen_lane.sv
rtl/wgen/lgm_wgen_weights.sv
rtl/wgen/lgm_wgen.sv
rtl/track/lgm_track_pkg.sv
rtl/track/lgm_track_ref.sv
rtl/track/lgm_track_lane.sv
rtl/track/lgm_track_total.sv
rtl/track/lgm_track_sum.sv
rtl/track/lgm_track_scale.sv
rtl/track/lgm_track_decide.sv
rtl/track/lgm_track_derate.sv
rtl/track/lgm_track_residual.sv
rtl/track/lgm_track_cell_cut.sv
rtl/track/lgm_track_cell_band.sv
rtl/track/lgm_track_cells.sv
rtl/track/lgm_track_verdict.sv
rtl/track/lgm_track.sv
rtl/eq/lgm_eq_chain.sv
rtl/eq/lgm_eq_stream.sv
rtl/eq/lgm_eq.sv
rtl/demap/lgm_demap_metric.sv
rtl/demap/lgm_demap_llr.sv
rtl/demap/lgm_demap_stream.sv
rtl/demap/lgm_demap_summary.sv
rtl/demap/lgm_demap_out.sv
rtl/demap/lgm_demap.sv
rtl/lgm_top.sv
