// lgm_eq
module lgm_eq
  import lgm_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 8,
  parameter int unsigned NUM_STREAMS = 4
) (
  input  logic clk,
  input  logic rst_ni,
  input  logic soft_reset_i,
  input  cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
  input  logic seq_eq_valid_i,
  input  eq_job_t seq_eq_job_i,
  output logic eq_wbuf_rd_valid_o,
  output logic [0:0] eq_wbuf_rd_bank_o,
  output logic [ToneW-1:0] eq_wbuf_rd_addr_o,
  input  logic [WordW-1:0] wbuf_eq_rd_data_i,
  input  logic wbuf_eq_rd_invalid_i,
  input  bank_tag_t [NumBanks-1:0] wbuf_eq_tag_i,
  output logic eq_demap_valid_o,
  output lgm_back_pkg::eq_demap_t eq_demap_tone_o,
  output events_t eq_events_o
);

endmodule
