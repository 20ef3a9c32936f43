# Control plane proof tasks

[tasks]
order
erase_back
back_credit
erase
recover
latency
bank_system
bank_wbuf
bank_ru

[options]
order: mode prove
order: depth 3
erase_back: mode prove
erase_back: depth 3
back_credit: mode prove
back_credit: depth 2
erase: mode bmc
erase: depth 26
recover: mode bmc
recover: depth 80
latency: mode bmc
latency: depth 40
bank_system: mode prove
bank_system: depth 4
bank_wbuf: mode prove
bank_wbuf: depth 8
bank_ru: mode prove
bank_ru: depth 4

[engines]
order: smtbmc bitwuzla
erase_back: smtbmc bitwuzla
back_credit: smtbmc bitwuzla
erase: abc bmc3
recover: abc bmc3
latency: abc bmc3
bank_system: smtbmc bitwuzla
bank_wbuf: abc pdr
bank_ru: smtbmc bitwuzla

[script]
order: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_order.sv
erase_back: read_slang --top lgm_formal_back_top -f rtl_back.f lgm_formal_back_top.sv lgm_formal_fifo_track.sv lgm_formal_back.sv
back_credit: read_slang --top lgm_formal_back_top -f rtl_back.f lgm_formal_back_top.sv lgm_formal_back_credit.sv
erase: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_erase.sv
recover: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_recover.sv
latency: read_slang -G ENV_MODE=1 --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_latency.sv
bank_system: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_bank.sv lgm_formal_access.sv
bank_wbuf: read_slang --top lgm_formal_wbuf_top -f rtl.f lgm_formal_wbuf_top.sv lgm_formal_bank.sv
bank_ru: read_slang --top lgm_formal_top -f rtl.f lgm_formal_top.sv lgm_formal_access.sv lgm_formal_ru_bind.sv
prep -flatten
cutpoint -blackbox
# Cut the FIFO columns that carry samples, the rows that a short run never reaches, and every
# column where no property reads the tone
cutpoint c:*u_fifo*g_tile_col?0?*u_macro.mem c:*u_fifo*g_tile_col?1?*u_macro.mem c:*u_fifo*g_tile_col?2?*u_macro.mem c:*u_fifo*g_tile_col?3?*u_macro.mem
erase: cutpoint c:*u_fifo*g_tile_row?1?*u_macro.mem c:*u_fifo*g_tile_row?2?*u_macro.mem c:*u_fifo*g_tile_row?3?*u_macro.mem
recover: cutpoint c:*u_fifo*u_macro.mem
latency: cutpoint c:*u_fifo*u_macro.mem
bank_system: cutpoint c:*u_fifo*u_macro.mem
bank_ru: cutpoint c:*u_fifo*u_macro.mem
# Cut the whole data FIFO and every context register, so that the order proof holds for any
# admission and framing decision. The checker keeps the word of the tracked beat itself.
order: cutpoint c:*u_fifo*u_macro.mem
order: cutpoint w:u_seq.ctx_q w:u_seq.snap_q w:u_seq.credit_q w:u_wbuf.state_q
# Cut the equalized symbols and the LLRs, the arithmetic that no erasure property reads
erase_back: cutpoint w:u_eq.x_hat_q23 w:u_eq.stage_clip w:u_demap.llr_i w:u_demap.llr_q
back_credit: cutpoint w:u_eq.x_hat_q23 w:u_eq.stage_clip w:u_demap.llr_i w:u_demap.llr_q
opt_clean

[files]
rtl.f
rtl_back.f
../../rtl/lgm_pkg.sv
../../rtl/seq/lgm_seq_pkg.sv
../../rtl/common/lgm_ram_1p.sv
../../rtl/common/lgm_ram_1r1w.sv
../../rtl/common/lgm_fifo.sv
../../rtl/common/lgm_ru_lookup.sv
../../rtl/wbuf/lgm_wbuf.sv
../../rtl/seq/lgm_seq_desc.sv
../../rtl/seq/lgm_seq_data.sv
../../rtl/seq/lgm_seq_issue.sv
../../rtl/seq/lgm_seq_bind.sv
../../rtl/seq/lgm_seq.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/eq/lgm_back_pkg.sv
../../rtl/common/lgm_cmul.sv
../../rtl/common/lgm_add_tree.sv
../../rtl/common/lgm_sign_count.sv
../../rtl/common/lgm_normalize.sv
../../rtl/common/lgm_recip.sv
../../rtl/eq/lgm_eq.sv
../../rtl/demap/lgm_demap_stream.sv
../../rtl/demap/lgm_demap_summary.sv
../../rtl/demap/lgm_demap_out.sv
../../rtl/demap/lgm_demap.sv
lgm_formal_regfile.sv
lgm_formal_top.sv
lgm_formal_order.sv
lgm_formal_erase.sv
lgm_formal_recover.sv
lgm_formal_latency.sv
lgm_formal_bank.sv
lgm_formal_access.sv
lgm_formal_ru_bind.sv
lgm_formal_wbuf_top.sv
lgm_formal_back_top.sv
lgm_formal_fifo_track.sv
lgm_formal_back.sv
lgm_formal_back_credit.sv
