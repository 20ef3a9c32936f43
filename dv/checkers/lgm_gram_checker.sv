// Gram unit checker
module lgm_gram_checker
  import lgm_pkg::*;
(
    input logic                        clk,
    input logic                        rst_ni,
    input logic                        soft_reset_i,
    input logic                        ingest_gram_valid_i,
    input lgm_front_pkg::ingest_gram_t ingest_gram_tone_i,
    input logic                        gram_inv_valid_o,
    input gram_inv_t                   gram_inv_blocks_o,
    input logic                        gram_wgen_valid_o,
    input gram_q_t                     gram_wgen_q_o
);

  localparam int unsigned Latency = lgm_front_pkg::GramLatency;
  localparam int unsigned QLatency = lgm_front_pkg::GramQLatency;

  int unsigned settled_q;
  logic        settled;
  logic        blocks_normalized;

  // Check the block-floating rule on a set of W-bit values
  function automatic logic set_normalized(input logic [16*InvW-1:0] flat, input int count,
                                          input int width);
    logic redundant;
    logic tight;
    logic nonzero;
    redundant = 1'b1;
    tight     = 1'b0;
    nonzero   = 1'b0;
    for (int v = 0; v < count; v++) begin
      if (flat[width*v+width-1] != flat[width*v+width-2]) redundant = 1'b0;
      if (flat[width*v+width-3] != flat[width*v+width-1]) tight = 1'b1;
      for (int b = 0; b < width; b++) if (flat[width*v+b]) nonzero = 1'b1;
    end
    return nonzero ? (redundant && tight) : 1'b1;
  endfunction

  assign blocks_normalized = set_normalized(
      (16 * InvW)'({gram_inv_blocks_o.a.off12, gram_inv_blocks_o.a.d22, gram_inv_blocks_o.a.d11}),
      4,
      InvW
  ) && set_normalized(
      (16 * InvW)'(gram_inv_blocks_o.b.entry), 8, InvW
  ) && set_normalized(
      (16 * InvW)'({gram_inv_blocks_o.d.off12, gram_inv_blocks_o.d.d22, gram_inv_blocks_o.d.d11}),
      4,
      InvW
  ) && set_normalized(
      (16 * InvW)'({gram_inv_blocks_o.p0.off, gram_inv_blocks_o.p0.d44,
                                      gram_inv_blocks_o.p0.d33, gram_inv_blocks_o.p0.d22,
                                      gram_inv_blocks_o.p0.d11}),
      16,
      CondW
  );

  // Count cycles since the last reset so that the latency checks see a full pipe
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 0;
    else if (soft_reset_i) settled_q <= 0;
    else if (settled_q <= Latency) settled_q <= settled_q + 1;
  end

  assign settled = settled_q > Latency;

  // Every input leaves once on each port after its fixed latency
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i || !settled)
                   gram_inv_valid_o == $past(
      ingest_gram_valid_i, Latency
  ))
  else $error("lgm_gram_checker: block output does not follow the input latency");

  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i || !settled)
                   gram_wgen_valid_o == $past(
      ingest_gram_valid_i, QLatency
  ))
  else $error("lgm_gram_checker: Q output does not follow the input latency");

  // Headers pass unchanged
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i || !settled)
                   gram_inv_valid_o |-> gram_inv_blocks_o.hdr == $past(
      ingest_gram_tone_i.hdr, Latency
  ))
  else $error("lgm_gram_checker: block header changed");

  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i || !settled)
                   gram_wgen_valid_o |-> gram_wgen_q_o.hdr == $past(
      ingest_gram_tone_i.hdr, QLatency
  ) && gram_wgen_q_o.tone_exp == $past(
      ingest_gram_tone_i.tone_exp, QLatency
  ))
  else $error("lgm_gram_checker: Q header changed");

  // Every block meets the block-floating rule
  assert property (@(posedge clk) disable iff (!rst_ni) gram_inv_valid_o |-> blocks_normalized)
  else $error("lgm_gram_checker: block is not normalized");

endmodule
