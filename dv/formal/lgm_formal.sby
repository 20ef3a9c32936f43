# Control plane proof tasks

[tasks]
order
erase_back
back_credit
erase
erase_cover
erase_flush
recover
recover_cover
latency
latency_cover
bank_system
bank_wbuf
bank_ru
progress
progress_cover
erase_error
latency_step
drop_data
drop_chest
drop_ingest

[options]
order: mode prove
order: depth 3
erase_back: mode prove
erase_back: depth 3
back_credit: mode prove
back_credit: depth 2
erase: mode bmc
erase: depth 28
erase_cover: mode cover
erase_cover: vcd_sim on
erase_cover: depth 28
erase_flush: mode prove
recover: mode bmc
recover: depth 80
recover_cover: mode cover
recover_cover: vcd_sim on
recover_cover: depth 80
latency: mode bmc
latency: depth 40
latency_cover: mode cover
latency_cover: vcd_sim on
latency_cover: depth 40
bank_system: mode prove
bank_system: depth 4
bank_wbuf: mode prove
bank_wbuf: depth 8
bank_ru: mode prove
bank_ru: depth 4
progress: mode bmc
progress: depth 48
progress_cover: mode cover
progress_cover: vcd_sim on
progress_cover: depth 48
erase_error: mode prove
erase_error: depth 5
latency_step: mode prove
latency_step: depth 5
drop_data: mode prove
drop_chest: mode prove
drop_ingest: mode prove

[engines]
order: smtbmc bitwuzla
erase_back: smtbmc bitwuzla
back_credit: smtbmc bitwuzla
erase: abc bmc3
erase_cover: smtbmc bitwuzla
erase_flush: abc pdr
recover: abc bmc3
recover_cover: smtbmc bitwuzla
latency: abc bmc3
latency_cover: smtbmc bitwuzla
bank_system: smtbmc bitwuzla
bank_wbuf: abc pdr
bank_ru: smtbmc bitwuzla
progress: abc bmc3
progress_cover: smtbmc bitwuzla
erase_error: smtbmc bitwuzla
latency_step: smtbmc bitwuzla
drop_data: abc pdr
drop_chest: abc pdr
drop_ingest: abc pdr

[script]
order: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_order.sv
erase_back: read_slang --top lgm_formal_back_top -f rtl_back.f lgm_formal_back_pkg.sv lgm_formal_back_top.sv lgm_formal_fifo_track.sv lgm_formal_back.sv
back_credit: read_slang --top lgm_formal_back_top -f rtl_back.f lgm_formal_back_top.sv lgm_formal_back_credit.sv
# Build the erasure and latency tasks with fewer tones, so that a whole packet fits their depth
erase: read_slang -G MAX_TONES=4 -G WBUF_TONES=4 --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_erase.sv
erase_cover: read_slang -G MAX_TONES=4 -G WBUF_TONES=4 --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_erase.sv lgm_formal_cover.sv
erase_flush: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_erase.sv
recover: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_recover.sv
recover_cover: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_recover.sv lgm_formal_recover_cover.sv
latency: read_slang -G ENV_MODE=1 -G MAX_TONES=8 -G WBUF_TONES=8 --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_latency.sv
latency_cover: read_slang -G ENV_MODE=1 -G MAX_TONES=8 -G WBUF_TONES=8 --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_latency.sv lgm_formal_cover.sv
bank_system: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_bank.sv lgm_formal_access.sv
bank_wbuf: read_slang --top lgm_formal_wbuf_top -f rtl.f lgm_formal_wbuf_top.sv lgm_formal_bank.sv
bank_ru: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_access.sv lgm_formal_ru_track.sv lgm_formal_ru_bind.sv
# Bound every answer of the stand-ins tightly, so that a delay of the sequencer itself fits the depth
progress: read_slang -G ENV_MODE=1 -G ENV_JOB_CYCLES=4 -G ENV_BUILD_CYCLES=4 --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_progress.sv
progress_cover: read_slang -G ENV_MODE=1 -G ENV_JOB_CYCLES=4 -G ENV_BUILD_CYCLES=4 --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_progress.sv lgm_formal_progress_cover.sv
erase_error: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_erase_error.sv
latency_step: read_slang -G ENV_MODE=1 --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_latency.sv lgm_formal_latency_count.sv
drop_data: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_drop.sv
drop_chest: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_drop.sv
drop_ingest: read_slang --top lgm_formal_ingest_top -f rtl_ingest.f lgm_formal_ingest_top.sv
prep -flatten
cutpoint -blackbox
# Cut the FIFO columns that carry samples, the rows that a short run never reaches, and every
# column where no property reads the tone
cutpoint c:*u_fifo*g_tile_col?0?*u_macro.mem c:*u_fifo*g_tile_col?1?*u_macro.mem c:*u_fifo*g_tile_col?2?*u_macro.mem c:*u_fifo*g_tile_col?3?*u_macro.mem
erase: cutpoint c:*u_fifo*g_tile_row?1?*u_macro.mem c:*u_fifo*g_tile_row?2?*u_macro.mem c:*u_fifo*g_tile_row?3?*u_macro.mem
erase_cover: cutpoint c:*u_fifo*g_tile_row?1?*u_macro.mem c:*u_fifo*g_tile_row?2?*u_macro.mem c:*u_fifo*g_tile_row?3?*u_macro.mem
erase_flush: cutpoint c:*u_fifo*g_tile_row?1?*u_macro.mem c:*u_fifo*g_tile_row?2?*u_macro.mem c:*u_fifo*g_tile_row?3?*u_macro.mem
# Cut the RU table checks and the RU lookup, whose only effect here is a malformed mark or a
# no-RU erasure
erase: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
erase: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
erase_cover: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
erase_cover: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
erase_flush: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
erase_flush: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
# Keep only the slot and last of each data FIFO entry, which decide admission
progress: cutpoint c:*u_fifo*g_tile_col?4?*u_macro.mem c:*u_fifo*g_tile_row?1?*u_macro.mem c:*u_fifo*g_tile_row?2?*u_macro.mem c:*u_fifo*g_tile_row?3?*u_macro.mem
progress_cover: cutpoint c:*u_fifo*g_tile_col?4?*u_macro.mem c:*u_fifo*g_tile_row?1?*u_macro.mem c:*u_fifo*g_tile_row?2?*u_macro.mem c:*u_fifo*g_tile_row?3?*u_macro.mem
progress: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
progress: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
progress_cover: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
progress_cover: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
erase_error: cutpoint c:*u_fifo*u_macro.mem
erase_error: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
erase_error: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
latency_step: cutpoint c:*u_fifo*u_macro.mem
latency_step: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
latency_step: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
# Leave the admission bound to the bounded latency task, and prove the credit and issue rules
latency_step: chformal -assert -remove c:u_latency.latency_admit
# Leave the flush property alone, which PDR proves for every reachable state
erase_flush: chformal -assert -remove c:u_erase.erase_desc_error
latency: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
latency: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
latency_cover: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
latency_cover: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
recover: cutpoint c:*u_fifo*u_macro.mem
recover_cover: cutpoint c:*u_fifo*u_macro.mem
latency: cutpoint c:*u_fifo*u_macro.mem
latency_cover: cutpoint c:*u_fifo*u_macro.mem
bank_system: cutpoint c:*u_fifo*u_macro.mem
bank_ru: cutpoint c:*u_fifo*u_macro.mem
drop_data: cutpoint c:*u_fifo*u_macro.mem
drop_chest: cutpoint c:*u_fifo*u_macro.mem
drop_data: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
drop_data: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
drop_chest: cutpoint w:u_seq.u_desc.overlap w:u_seq.u_desc.max_end w:u_seq.u_desc.entry_range_bad
drop_chest: cutpoint w:u_seq.u_desc.entry_streams_bad w:u_seq.u_desc.entry_chains_bad w:u_seq.u_issue.hit
# Check each stream in its own task, so that a failure of one leaves the other decided
drop_data: chformal -assert -remove c:u_drop.drop_chest
drop_chest: chformal -assert -remove c:u_drop.drop_data
# Cut the whole data FIFO and every context register, so that the order proof holds for any
# admission and framing decision. The checker keeps the word of the tracked beat itself.
order: cutpoint c:*u_fifo*u_macro.mem
order: cutpoint w:u_seq.u_ctx.ctx_q w:u_seq.u_snap.snap_q w:u_seq.u_tables.tables_q w:u_seq.u_ctx.credit_q w:u_wbuf.state_q
# Cut the equalized symbols and the LLRs, the arithmetic that no erasure property reads
erase_back: cutpoint w:u_eq.x_hat_q19 w:u_eq.stage_clip w:u_demap.stream_beat_llr_i_q9 w:u_demap.stream_beat_llr_q_q9
back_credit: cutpoint w:u_eq.x_hat_q19 w:u_eq.stage_clip w:u_demap.stream_beat_llr_i_q9 w:u_demap.stream_beat_llr_q_q9
opt_clean

[files]
rtl.f
rtl_back.f
rtl_ingest.f
../../rtl/lgm_pkg.sv
../../rtl/ingest/lgm_front_pkg.sv
../../rtl/seq/lgm_seq_pkg.sv
../../rtl/common/lgm_ram_1p.sv
../../rtl/common/lgm_ram_1r1w.sv
../../rtl/common/lgm_fifo.sv
../../rtl/common/lgm_ru_lookup.sv
../../rtl/wbuf/lgm_wbuf.sv
../../rtl/seq/lgm_seq_desc.sv
../../rtl/seq/lgm_seq_data.sv
../../rtl/seq/lgm_seq_issue.sv
../../rtl/seq/lgm_seq_bank.sv
../../rtl/seq/lgm_seq_bind.sv
../../rtl/seq/lgm_seq_snap.sv
../../rtl/seq/lgm_seq_tables.sv
../../rtl/seq/lgm_seq_ctx.sv
../../rtl/seq/lgm_seq.sv
../../rtl/macros/lgm_macro_ram.sv
../../rtl/macros/lgm_macro_regfile.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/eq/lgm_back_pkg.sv
../../rtl/eq/lgm_eq_pkg.sv
../../rtl/common/lgm_cmul.sv
../../rtl/common/lgm_add_tree.sv
../../rtl/common/lgm_sign_count.sv
../../rtl/common/lgm_normalize.sv
../../rtl/ingest/lgm_ingest_scale_rom.sv
../../rtl/ingest/lgm_ingest_setup.sv
../../rtl/ingest/lgm_ingest_bg.sv
../../rtl/ingest/lgm_ingest.sv
../../rtl/common/lgm_recip.sv
../../rtl/eq/lgm_eq_chain.sv
../../rtl/eq/lgm_eq_stream.sv
../../rtl/eq/lgm_eq.sv
../../rtl/demap/lgm_demap_metric.sv
../../rtl/demap/lgm_demap_llr.sv
../../rtl/demap/lgm_demap_stream.sv
../../rtl/demap/lgm_demap_summary.sv
../../rtl/demap/lgm_demap_out.sv
../../rtl/demap/lgm_demap.sv
lgm_formal_regfile.sv
lgm_formal_top.sv
lgm_formal_order.sv
lgm_formal_erase.sv
lgm_formal_recover.sv
lgm_formal_recover_cover.sv
lgm_formal_latency.sv
lgm_formal_cover.sv
lgm_formal_bank.sv
lgm_formal_access.sv
lgm_formal_ru_track.sv
lgm_formal_ru_bind.sv
lgm_formal_wbuf_top.sv
lgm_formal_back_top.sv
lgm_formal_fifo_track.sv
lgm_formal_back_pkg.sv
lgm_formal_back.sv
lgm_formal_back_credit.sv
lgm_formal_progress.sv
lgm_formal_progress_cover.sv
lgm_formal_erase_error.sv
lgm_formal_latency_count.sv
lgm_formal_drop.sv
lgm_formal_ingest_top.sv
