rtl/macros/lgm_macro_ram.sv
rtl/macros/lgm_macro_regfile.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/lgm_pkg.sv
rtl/seq/lgm_seq_pkg.sv
rtl/common/lgm_ram_1p.sv
rtl/common/lgm_ram_1r1w.sv
rtl/common/lgm_fifo.sv
rtl/common/lgm_ru_lookup.sv
rtl/wbuf/lgm_wbuf.sv
rtl/seq/lgm_seq_desc.sv
rtl/seq/lgm_seq_data.sv
rtl/seq/lgm_seq_issue.sv
rtl/seq/lgm_seq_bank.sv
rtl/seq/lgm_seq_bind.sv
rtl/seq/lgm_seq_snap.sv
rtl/seq/lgm_seq_tables.sv
rtl/seq/lgm_seq_ctx.sv
rtl/seq/lgm_seq.sv
dv/checkers/lgm_fifo_checker.sv
dv/checkers/lgm_seq_checker.sv
dv/checkers/lgm_wbuf_checker.sv
dv/unit/seq/tb_lgm_seq.sv
