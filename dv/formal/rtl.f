lgm_pkg.sv
lgm_front_pkg.sv
lgm_seq_pkg.sv
lgm_ram_1p.sv
lgm_ram_1r1w.sv
lgm_fifo.sv
lgm_ru_lookup.sv
lgm_wbuf.sv
lgm_seq_desc.sv
lgm_seq_data.sv
lgm_seq_issue.sv
lgm_seq_bank.sv
lgm_seq_bind.sv
lgm_seq_snap.sv
lgm_seq_tables.sv
lgm_seq_ctx.sv
lgm_seq.sv
lgm_macro_ram.sv
lgm_macro_regfile.sv
fakeram7_64x256.sv
fakeram7_256x256.sv
fakeregfile_64x64.sv
lgm_formal_regfile.sv
