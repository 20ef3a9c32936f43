// Demapper checker
module lgm_demap_checker
  import lgm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_ni,
    input logic                 soft_reset_i,
    input logic                 demap_seq_credit_o,
    input logic                 llr_fifo_full,
    input logic                 llr_fifo_pop,
    input logic                 fifo_push,
    input logic [ LlrDataW-1:0] m_axis_llr_tdata,
    input logic [ LlrUserW-1:0] m_axis_llr_tuser,
    input logic                 m_axis_llr_tvalid,
    input logic                 m_axis_llr_tready,
    input logic                 m_axis_llr_tlast,
    input logic [SinrDataW-1:0] m_axis_sinr_tdata,
    input logic                 m_axis_sinr_tvalid,
    input logic                 m_axis_sinr_tready,
    input logic                 m_axis_sinr_tlast
);

  localparam int unsigned ReasonLsb = 8;
  localparam int unsigned BitsLsb = 12;

  // Credits keep the LLR FIFO from overflowing
  assert property (@(posedge clk) disable iff (!rst_ni) fifo_push |-> !llr_fifo_full)
  else $error("lgm_demap_checker: LLR FIFO pushed while full");

  assert property (@(posedge clk) disable iff (!rst_ni) demap_seq_credit_o == llr_fifo_pop)
  else $error("lgm_demap_checker: credit not tied to a FIFO pop");

  // Erased tones carry no LLR
  assert property (@(posedge clk) disable iff (!rst_ni) m_axis_llr_tvalid && reason_is_erasure(
      m_axis_llr_tuser[ReasonLsb+:4]
  ) |-> m_axis_llr_tdata == '0)
  else $error("lgm_demap_checker: erased tone with nonzero LLRs");

  // Lanes at and above the bits per symbol are zero
  always @(posedge clk) begin
    if (rst_ni && m_axis_llr_tvalid) begin
      for (int k = 0; k < MaxStreams; k++) begin
        for (int b = 0; b < MaxBits; b++) begin
          if (4'(b) >= m_axis_llr_tuser[BitsLsb+:4]) begin
            assert (m_axis_llr_tdata[96*k+8*b+:8] == '0)
            else $error("lgm_demap_checker: lane %0d of stream %0d above the bits", b, k);
          end
        end
      end
    end
  end

  lgm_axis_checker #(
      .DW(LlrDataW),
      .UW(LlrUserW)
  ) u_llr_axis (
      .clk   (clk),
      .rst_ni(rst_ni),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata (m_axis_llr_tdata),
      .tuser (m_axis_llr_tuser),
      .tlast (m_axis_llr_tlast)
  );

  lgm_axis_checker #(
      .DW(SinrDataW),
      .UW(1)
  ) u_sinr_axis (
      .clk   (clk),
      .rst_ni(rst_ni),
      .tvalid(m_axis_sinr_tvalid),
      .tready(m_axis_sinr_tready),
      .tdata (m_axis_sinr_tdata),
      .tuser (1'b0),
      .tlast (m_axis_sinr_tlast)
  );

  logic unused_inputs;
  assign unused_inputs = soft_reset_i;

endmodule

bind lgm_demap lgm_demap_checker u_lgm_demap_checker (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .soft_reset_i      (soft_reset_i),
    .demap_seq_credit_o(demap_seq_credit_o),
    .llr_fifo_full     (llr_fifo_full),
    .llr_fifo_pop      (llr_fifo_pop),
    .fifo_push         (valid_q[LastStage]),
    .m_axis_llr_tdata  (m_axis_llr_tdata),
    .m_axis_llr_tuser  (m_axis_llr_tuser),
    .m_axis_llr_tvalid (m_axis_llr_tvalid),
    .m_axis_llr_tready (m_axis_llr_tready),
    .m_axis_llr_tlast  (m_axis_llr_tlast),
    .m_axis_sinr_tdata (m_axis_sinr_tdata),
    .m_axis_sinr_tvalid(m_axis_sinr_tvalid),
    .m_axis_sinr_tready(m_axis_sinr_tready),
    .m_axis_sinr_tlast (m_axis_sinr_tlast)
);
