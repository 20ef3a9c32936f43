// lgm_wgen
module lgm_wgen
  import lgm_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 8,
  parameter int unsigned NUM_STREAMS = 4
) (
  input  logic clk,
  input  logic rst_ni,
  input  logic soft_reset_i,
  input  cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
  input  logic gram_wgen_valid_i,
  input  gram_q_t gram_wgen_q_i,
  input  logic inv_wgen_valid_i,
  input  inv_out_t inv_wgen_r_i,
  output logic wgen_wbuf_wr_valid_o,
  output logic [0:0] wgen_wbuf_wr_bank_o,
  output logic [ToneW-1:0] wgen_wbuf_wr_addr_o,
  output wword_t wgen_wbuf_wr_data_o,
  output logic wgen_wbuf_wr_eoj_o,
  output logic wgen_wbuf_wr_dummy_o,
  output events_t wgen_events_o
);

endmodule
