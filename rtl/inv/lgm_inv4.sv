// lgm_inv4
module lgm_inv4
  import lgm_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 4
) (
  input  logic clk,
  input  logic rst_ni,
  input  logic soft_reset_i,
  input  cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
  input  logic gram_inv_valid_i,
  input  gram_inv_t gram_inv_blocks_i,
  output logic inv_wgen_valid_o,
  output inv_out_t inv_wgen_r_o,
  output events_t inv_events_o
);

endmodule
