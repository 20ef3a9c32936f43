// Ingest protocol checker
module lgm_ingest_checker
  import lgm_pkg::*;
#(
    parameter int unsigned WRITE_LATENCY = 64
) (
    input logic                        clk,
    input logic                        rst_ni,
    input logic                        soft_reset_i,
    input logic                        s_axis_chest_tvalid,
    input logic                        s_axis_chest_tready,
    input logic                        seq_ingest_job_valid_i,
    input logic                        ingest_seq_job_ready_o,
    input logic                        ingest_seq_done_o,
    input logic                        ingest_seq_bg_ready_o,
    input logic                        ingest_seq_bg_done_o,
    input logic                        ingest_gram_valid_o,
    input logic                        ingest_track_valid_o,
    input track_tap_t                  ingest_track_tap_o,
    input lgm_front_pkg::ingest_gram_t ingest_gram_tone_o,
    input logic                        ingest_wbuf_wr_valid_o,
    input logic                        ingest_wbuf_wr_eoj_o,
    input logic                        ingest_wbuf_rd_valid_o
);

  localparam int unsigned EntryW = SampleW;

  logic             tone_open_q;
  logic [ TagW-1:0] tone_tag_q;
  logic [ToneW-1:0] tone_next_q;
  logic             gram_tone;
  logic             gram_normalized;

  // Check the block-floating rule on the 64 values of a tone
  function automatic logic tone_normalized(input hmat_t h);
    logic [2*MaxChains*MaxStreams*EntryW-1:0] flat;
    logic redundant;
    logic tight;
    logic nonzero;
    flat      = h;
    redundant = 1'b1;
    tight     = 1'b0;
    nonzero   = 1'b0;
    for (int v = 0; v < 2 * MaxChains * MaxStreams; v++) begin
      if (flat[EntryW*v+EntryW-1] != flat[EntryW*v+EntryW-2]) redundant = 1'b0;
      if (flat[EntryW*v+EntryW-3] != flat[EntryW*v+EntryW-1]) tight = 1'b1;
      if (flat[EntryW*v+:EntryW] != '0) nonzero = 1'b1;
    end
    return nonzero ? (redundant && tight) : 1'b1;
  endfunction

  // Follow the tone index of compute tones
  assign gram_tone = ingest_gram_valid_o && !ingest_gram_tone_o.hdr.dummy
                  && !ingest_gram_tone_o.hdr.bg;
  assign gram_normalized = tone_normalized(ingest_gram_tone_o.h);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tone_open_q <= 1'b0;
      tone_tag_q  <= '0;
      tone_next_q <= '0;
    end else if (soft_reset_i) begin
      tone_open_q <= 1'b0;
    end else if (ingest_gram_valid_o && !ingest_gram_tone_o.hdr.bg) begin
      tone_open_q <= !ingest_gram_tone_o.hdr.eoj;
      tone_tag_q  <= ingest_gram_tone_o.hdr.tag;
      tone_next_q <= ingest_gram_tone_o.hdr.tone + 1'b1;
    end
  end

  // Nothing is taken during a soft reset
  assert property (@(posedge clk) disable iff (!rst_ni)
                   soft_reset_i |-> !s_axis_chest_tready && !ingest_seq_job_ready_o
                   && !ingest_seq_bg_ready_o)
  else $error("lgm_ingest_checker: a ready is high during soft reset");

  // A job is taken only against a presented beat, never with the beat itself
  assert property (@(posedge clk) disable iff (!rst_ni)
                   ingest_seq_job_ready_o |-> seq_ingest_job_valid_i && s_axis_chest_tvalid
                   && !s_axis_chest_tready)
  else $error("lgm_ingest_checker: job taken without its beat");

  // Tones of one job leave in increasing order
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
                   gram_tone && tone_open_q && ingest_gram_tone_o.hdr.tag == tone_tag_q
                   |-> ingest_gram_tone_o.hdr.tone == tone_next_q)
  else $error("lgm_ingest_checker: compute tones out of order");

  // Every tone meets the block-floating rule
  assert property (@(posedge clk) disable iff (!rst_ni) ingest_gram_valid_o |-> gram_normalized)
  else $error("lgm_ingest_checker: tone is not normalized");

  // A dummy slot carries no channel on the tap
  assert property (@(posedge clk) disable iff (!rst_ni)
                   ingest_track_valid_o && ingest_track_tap_o.dummy |-> ingest_track_tap_o.h == '0)
  else $error("lgm_ingest_checker: dummy tap slot with a nonzero channel");

  // Read-back slots are two cycles apart and never meet a weight write
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
                   ingest_wbuf_rd_valid_o |=> !ingest_wbuf_rd_valid_o)
  else $error("lgm_ingest_checker: read-back slots closer than two cycles");

  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
                   ingest_wbuf_rd_valid_o |-> !$past(
      ingest_wbuf_rd_valid_o, WRITE_LATENCY
  ))
  else $error("lgm_ingest_checker: read-back meets the write of an earlier tone");

  // A background build ends on its end-of-job slot
  assert property (@(posedge clk) disable iff (!rst_ni)
                   ingest_seq_bg_done_o |-> ingest_gram_valid_o && ingest_gram_tone_o.hdr.bg
                   && ingest_gram_tone_o.hdr.eoj)
  else $error("lgm_ingest_checker: build done without its end-of-job slot");

  // Done and bank-write strobes are known out of reset
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      {ingest_seq_done_o, ingest_wbuf_wr_valid_o, ingest_wbuf_wr_eoj_o}
  ))
  else $error("lgm_ingest_checker: a strobe is unknown");

endmodule
