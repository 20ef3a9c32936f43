// lgm_track
module lgm_track
  import lgm_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 8,
  parameter int unsigned NUM_STREAMS = 4
) (
  input  logic clk,
  input  logic rst_ni,
  input  logic soft_reset_i,
  input  cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
  input  logic ingest_track_valid_i,
  input  track_tap_t ingest_track_tap_i,
  input  bank_tag_t [NumBanks-1:0] wbuf_track_tag_i,
  output logic track_seq_verdict_valid_o,
  output verdict_t track_seq_verdict_o,
  output events_t track_events_o
);

endmodule
