// Tone conservation and order proof
module lgm_formal_order
  import lgm_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic [5:0] pick_i,
    input logic data_valid_i,
    input logic data_ready_i,
    input logic [ToneW-1:0] data_tone_i,
    input logic [SymbolW-1:0] data_symbol_i,
    input logic [TagW-1:0] data_tag_i,
    input logic data_last_i,
    input logic data_dropped_i,
    input logic eq_valid_i,
    input eq_job_t eq_job_i
);

  localparam int unsigned CountW = 6;

  logic [CountW-1:0] pick_q;

  // Beat accepted last cycle, waiting for its drop report
  logic beat_valid_q;
  logic [ToneW-1:0] beat_tone_q;
  logic [SymbolW-1:0] beat_symbol_q;
  logic [TagW-1:0] beat_tag_q;
  logic beat_last_q;

  // Chosen beat and the counts on both sides
  logic [CountW-1:0] taken_q;
  logic [CountW-1:0] issued_q;
  logic chosen_q;
  logic [ToneW-1:0] chosen_tone_q;
  logic [SymbolW-1:0] chosen_symbol_q;
  logic [TagW-1:0] chosen_tag_q;
  logic chosen_last_q;

  // Previous admitted tone
  logic prev_valid_q;
  logic prev_last_q;
  logic [CtxW-1:0] prev_ctx_q;

  logic beat_taken;
  logic index_erased;

  assign beat_taken   = beat_valid_q && !data_dropped_i;
  assign index_erased = reason_is_erasure(eq_job_i.reason) && (eq_job_i.reason <= ReasonDataIndex);

  // Choose the tracked beat during reset and keep it
  always_ff @(posedge clk) begin
    if (!rst_ni) pick_q <= pick_i;
  end

  // Count taken beats and admitted tones, and keep the chosen beat
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      taken_q      <= '0;
      issued_q     <= '0;
      chosen_q     <= 1'b0;
      prev_valid_q <= 1'b0;
    end else if (soft_reset_i) begin
      beat_valid_q <= 1'b0;
      taken_q      <= '0;
      issued_q     <= '0;
      chosen_q     <= 1'b0;
      prev_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= data_valid_i && data_ready_i;
      if (beat_taken) begin
        if (taken_q != '1) taken_q <= taken_q + CountW'(1);
        if (taken_q == pick_q) chosen_q <= 1'b1;
      end
      if (eq_valid_i) begin
        if (issued_q != '1) issued_q <= issued_q + CountW'(1);
        prev_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    beat_tone_q   <= data_tone_i;
    beat_symbol_q <= data_symbol_i;
    beat_tag_q    <= data_tag_i;
    beat_last_q   <= data_last_i;
    if (beat_taken && (taken_q == pick_q)) begin
      chosen_tone_q   <= beat_tone_q;
      chosen_symbol_q <= beat_symbol_q;
      chosen_tag_q    <= beat_tag_q;
      chosen_last_q   <= beat_last_q;
    end
    if (eq_valid_i) begin
      prev_last_q <= eq_job_i.last;
      prev_ctx_q  <= eq_job_i.ctx;
    end
  end

  // Check the admitted tones against the taken beats
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i && eq_valid_i) begin
      order_no_extra : assert (issued_q < taken_q);
      if (issued_q == pick_q) begin
        order_tag : assert (chosen_q && (eq_job_i.tag == chosen_tag_q));
        order_index :
        assert (chosen_q && (((eq_job_i.tone == chosen_tone_q)
                                             && (eq_job_i.symbol == chosen_symbol_q))
                                            || index_erased));
        order_last : assert (chosen_q && (!chosen_last_q || eq_job_i.last));
      end
      if (prev_valid_q && !prev_last_q) order_packet : assert (eq_job_i.ctx == prev_ctx_q);
    end
  end

endmodule

bind lgm_formal_top lgm_formal_order u_order (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .soft_reset_i  (soft_reset_i),
    .pick_i        (pick_i),
    .data_valid_i  (data_valid_i),
    .data_ready_i  (s_axis_data_tready),
    .data_tone_i   (data_tone_i),
    .data_symbol_i (data_symbol_i),
    .data_tag_i    (data_tag_i),
    .data_last_i   (data_last_i),
    .data_dropped_i(seq_events.data_dropped),
    .eq_valid_i    (seq_eq_valid),
    .eq_job_i      (seq_eq_job)
);
