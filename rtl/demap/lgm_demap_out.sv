// Output register with packet closing
module lgm_demap_out #(
    parameter int unsigned DW = 64
) (
    input  logic          clk,
    input  logic          rst_ni,
    input  logic          soft_reset_i,
    input  logic          fifo_empty_i,
    input  logic [DW-1:0] fifo_data_i,
    input  logic          fifo_last_i,
    output logic          fifo_pop_o,
    output logic [DW-1:0] recent_data_o,
    input  logic [DW-1:0] close_data_i,
    output logic          m_tvalid_o,
    input  logic          m_tready_i,
    output logic [DW-1:0] m_tdata_o,
    output logic          m_tlast_o
);

  logic          out_valid_q;
  logic [DW-1:0] out_data_q;
  logic          out_last_q;
  logic          open_q;
  logic          close_pending_q;
  logic          slot_free;
  logic          load_close;

  // Load the register when it frees, a pending close first
  assign slot_free  = !out_valid_q || m_tready_i;
  assign load_close = close_pending_q && slot_free && !soft_reset_i;
  assign fifo_pop_o = !fifo_empty_i && slot_free && !soft_reset_i && !close_pending_q;

  // Hold the beat and packet state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      out_last_q      <= 1'b0;
      open_q          <= 1'b0;
      close_pending_q <= 1'b0;
    end else begin
      if (load_close) begin
        out_valid_q     <= 1'b1;
        out_last_q      <= 1'b1;
        open_q          <= 1'b0;
        close_pending_q <= 1'b0;
      end else if (fifo_pop_o) begin
        out_valid_q <= 1'b1;
        out_last_q  <= fifo_last_i;
        open_q      <= !fifo_last_i;
      end else if (m_tready_i) begin
        out_valid_q <= 1'b0;
      end

      // Arm one closing beat when a soft reset cuts an open packet
      if (soft_reset_i && open_q) close_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_close) out_data_q <= close_data_i;
    else if (fifo_pop_o) out_data_q <= fifo_data_i;
  end

  assign m_tvalid_o    = out_valid_q;
  assign m_tdata_o     = out_data_q;
  assign m_tlast_o     = out_last_q;
  assign recent_data_o = out_data_q;

endmodule
