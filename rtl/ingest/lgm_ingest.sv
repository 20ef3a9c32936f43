// lgm_ingest
module lgm_ingest
  import lgm_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 8,
  parameter int unsigned NUM_STREAMS = 4,
  parameter int unsigned MAX_TONES = 4096,
  parameter int unsigned NUM_RUS = 16
) (
  input  logic clk,
  input  logic rst_ni,
  input  logic soft_reset_i,
  input  logic s_axis_chest_tvalid,
  output logic s_axis_chest_tready,
  input  logic [ChestDataW-1:0] s_axis_chest_tdata,
  input  logic [ChestUserW-1:0] s_axis_chest_tuser,
  input  logic s_axis_chest_tlast,
  input  cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
  input  logic seq_ingest_job_valid_i,
  output logic ingest_seq_job_ready_o,
  input  chest_job_t seq_ingest_job_i,
  input  logic [NumTags-1:0] seq_ingest_later_tags_i,
  input  logic seq_ingest_desc_pending_i,
  output logic ingest_seq_done_o,
  output chest_status_t ingest_seq_status_o,
  input  logic seq_ingest_bg_valid_i,
  output logic ingest_seq_bg_ready_o,
  input  bg_job_t seq_ingest_bg_job_i,
  input  logic seq_ingest_bg_abort_i,
  output logic ingest_seq_bg_done_o,
  output logic ingest_gram_valid_o,
  output lgm_front_pkg::ingest_gram_t ingest_gram_tone_o,
  output logic ingest_track_valid_o,
  output track_tap_t ingest_track_tap_o,
  output logic ingest_wbuf_wr_valid_o,
  output logic [0:0] ingest_wbuf_wr_bank_o,
  output logic [ToneW-1:0] ingest_wbuf_wr_addr_o,
  output hword_t ingest_wbuf_wr_data_o,
  output logic ingest_wbuf_wr_eoj_o,
  output logic ingest_wbuf_rd_valid_o,
  output logic [0:0] ingest_wbuf_rd_bank_o,
  output logic [ToneW-1:0] ingest_wbuf_rd_addr_o,
  input  logic [WordW-1:0] wbuf_ingest_rd_data_i,
  input  bank_tag_t [NumBanks-1:0] wbuf_ingest_tag_i,
  output logic ingest_wbuf_tag_valid_o,
  output logic [0:0] ingest_wbuf_tag_bank_o,
  output logic [ScaleW-1:0][MaxChains-1:0] ingest_wbuf_tag_scale_o,
  output noise_var_t [MaxChains-1:0] ingest_wbuf_tag_noise_o,
  output events_t ingest_events_o
);

endmodule
