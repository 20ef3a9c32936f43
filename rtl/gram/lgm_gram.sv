// lgm_gram
module lgm_gram
  import lgm_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 8,
  parameter int unsigned NUM_STREAMS = 4
) (
  input  logic clk,
  input  logic rst_ni,
  input  logic soft_reset_i,
  input  cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
  input  logic ingest_gram_valid_i,
  input  lgm_front_pkg::ingest_gram_t ingest_gram_tone_i,
  output logic gram_inv_valid_o,
  output gram_inv_t gram_inv_blocks_o,
  output logic gram_wgen_valid_o,
  output gram_q_t gram_wgen_q_o,
  output events_t gram_events_o
);

endmodule
