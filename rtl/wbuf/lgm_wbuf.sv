// lgm_wbuf
module lgm_wbuf
  import lgm_pkg::*;
#(
  parameter int unsigned WBUF_TONES = 4096
) (
  input  logic clk,
  input  logic rst_ni,
  input  logic soft_reset_i,
  input  logic seq_wbuf_cmd_valid_i,
  input  bank_cmd_t seq_wbuf_cmd_i,
  output bank_state_e [NumBanks-1:0] wbuf_all_state_o,
  output bank_tag_t [NumBanks-1:0] wbuf_all_tag_o,
  output logic [NumBanks-1:0][ToneCountW-1:0] wbuf_all_watermark_o,
  input  logic ingest_wbuf_tag_valid_i,
  input  logic [0:0] ingest_wbuf_tag_bank_i,
  input  logic [ScaleW-1:0][MaxChains-1:0] ingest_wbuf_tag_scale_i,
  input  noise_var_t [MaxChains-1:0] ingest_wbuf_tag_noise_i,
  input  logic wgen_wbuf_wr_valid_i,
  input  logic [0:0] wgen_wbuf_wr_bank_i,
  input  logic [ToneW-1:0] wgen_wbuf_wr_addr_i,
  input  wword_t wgen_wbuf_wr_data_i,
  input  logic wgen_wbuf_wr_eoj_i,
  input  logic wgen_wbuf_wr_dummy_i,
  input  logic ingest_wbuf_wr_valid_i,
  input  logic [0:0] ingest_wbuf_wr_bank_i,
  input  logic [ToneW-1:0] ingest_wbuf_wr_addr_i,
  input  hword_t ingest_wbuf_wr_data_i,
  input  logic ingest_wbuf_wr_eoj_i,
  input  logic ingest_wbuf_rd_valid_i,
  input  logic [0:0] ingest_wbuf_rd_bank_i,
  input  logic [ToneW-1:0] ingest_wbuf_rd_addr_i,
  output logic [WordW-1:0] wbuf_ingest_rd_data_o,
  input  logic eq_wbuf_rd_valid_i,
  input  logic [0:0] eq_wbuf_rd_bank_i,
  input  logic [ToneW-1:0] eq_wbuf_rd_addr_i,
  output logic [WordW-1:0] wbuf_eq_rd_data_o,
  output logic wbuf_eq_rd_invalid_o,
  output events_t wbuf_events_o
);

endmodule
