// Data tone input
module lgm_seq_data
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic rst_ready_ni,
    input logic soft_reset_i,
    input logic s_axis_data_tvalid,
    output logic s_axis_data_tready,
    input logic [DataDataW-1:0] s_axis_data_tdata,
    input logic [DataUserW-1:0] s_axis_data_tuser,
    input logic s_axis_data_tlast,
    input logic open_valid_i,
    input logic [SlotW-1:0] open_slot_i,
    input logic [TagW-1:0] open_tag_i,
    input logic [ToneCountW-1:0] open_tone_count_i,
    input logic open_malformed_i,
    input logic open_flushed_i,
    input logic [TimeoutW-1:0] open_timeout_i,
    input logic [NumTags-1:0] later_tags_i,
    input logic desc_pending_i,
    output logic close_o,
    output logic close_empty_o,
    output logic head_valid_o,
    output data_entry_t head_o,
    input logic pop_i,
    output logic fifo_empty_o,
    output logic hold_valid_o,
    output logic mal_order_o,
    output logic mal_early_o,
    output logic mal_no_last_o,
    output logic mal_timeout_o,
    output logic dropped_o,
    output logic stall_o
);

  localparam int unsigned EntryW = $bits(data_entry_t);
  localparam int unsigned CountW = $clog2(DataFifoDepth + 1);

  // Held beat and indices
  logic hold_valid_q;
  data_entry_t hold_q;
  logic started_q;
  logic [ToneW-1:0] expect_tone_q;
  logic [SymbolW-1:0] expect_symbol_q;
  logic [TimeoutW-1:0] idle_q;

  // FIFO ports
  logic fifo_full;
  logic fifo_empty;
  logic fifo_push;
  data_entry_t fifo_wdata;
  logic [EntryW-1:0] fifo_rdata;
  // Occupancy unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CountW-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat fields
  logic [TagW-1:0] beat_tag;
  logic [ToneW-1:0] beat_tone;
  logic [SymbolW-1:0] beat_symbol;
  logic beat_own;
  logic beat_later;
  logic beat_unknown;
  logic beat_order_error;
  logic symbol_end;

  // Actions of this cycle
  logic retire_last;
  logic hold_free;
  logic take;
  logic drop;
  logic close_by_tag;
  logic close_by_timeout;
  logic close_by_flush;
  logic open_hold;
  data_entry_t beat_entry;

  // Unpack the beat
  assign beat_tag = s_axis_data_tuser[DataTagLsb+:TagW];
  assign beat_tone = s_axis_data_tuser[DataToneLsb+:ToneW];
  assign beat_symbol = s_axis_data_tuser[DataSymbolLsb+:SymbolW];

  // Classify the beat by its tag
  assign beat_own = open_valid_i && (beat_tag == open_tag_i);
  assign beat_later = !beat_own && later_tags_i[beat_tag];
  assign beat_unknown = !beat_own && !beat_later;

  // Check the tone and symbol order
  assign symbol_end = ({1'b0, expect_tone_q} + ToneCountW'(1)) >= open_tone_count_i;
  assign beat_order_error = !open_malformed_i
      && ((beat_tone != expect_tone_q) || (beat_symbol != expect_symbol_q));

  // Build the FIFO entry
  always_comb begin
    beat_entry.last   = s_axis_data_tlast;
    beat_entry.slot   = open_slot_i;
    beat_entry.reason = beat_order_error ? ReasonDataIndex : ReasonOk;
    beat_entry.tag    = beat_tag;
    beat_entry.symbol = open_malformed_i ? beat_symbol : expect_symbol_q;
    beat_entry.tone   = open_malformed_i ? beat_tone : expect_tone_q;
    beat_entry.phase  = s_axis_data_tuser[DataCosLsb+:2*SampleW];
    beat_entry.y      = yvec_t'(s_axis_data_tdata);
  end

  // Decide what moves this cycle
  assign open_hold   = hold_valid_q && !hold_q.last;
  assign retire_last = hold_valid_q && hold_q.last && !fifo_full;
  assign hold_free   = !hold_valid_q || retire_last;

  always_comb begin
    take             = 1'b0;
    drop             = 1'b0;
    close_by_tag     = 1'b0;
    close_by_timeout = 1'b0;
    close_by_flush   = 1'b0;
    if (!soft_reset_i) begin
      // Close a flushed packet
      if (open_valid_i && open_flushed_i) begin
        close_by_flush = open_hold ? !fifo_full : 1'b1;
        drop = s_axis_data_tvalid && beat_unknown && !desc_pending_i;
      end else if (s_axis_data_tvalid && beat_own) begin
        take = open_hold ? !fifo_full : hold_free;
      end else if (s_axis_data_tvalid && beat_later) begin
        close_by_tag = open_hold ? !fifo_full : open_valid_i;
      end else if (s_axis_data_tvalid && beat_unknown && !desc_pending_i) begin
        drop = 1'b1;
      end
      if (!take && !close_by_tag && !close_by_flush && open_hold && (open_timeout_i != '0)
          && (idle_q >= open_timeout_i) && !fifo_full) begin
        close_by_timeout = 1'b1;
      end
    end
  end

  // Hold TREADY low in reset, because the idle state would drop a presented beat.
  assign s_axis_data_tready = rst_ready_ni && (take || drop);

  // Push the held beat
  always_comb begin
    fifo_push  = 1'b0;
    fifo_wdata = hold_q;
    if (retire_last) begin
      fifo_push = 1'b1;
    end else if (open_hold && (take || close_by_tag || close_by_timeout || close_by_flush)) begin
      fifo_push       = 1'b1;
      fifo_wdata.last = close_by_tag || close_by_timeout || close_by_flush;
    end
  end

  // Close the open packet
  assign close_o = (take && s_axis_data_tlast) || close_by_tag || close_by_timeout
      || close_by_flush;
  assign close_empty_o = (close_by_tag || close_by_flush) && !started_q;

  // Track the open packet
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q    <= 1'b0;
      started_q       <= 1'b0;
      expect_tone_q   <= '0;
      expect_symbol_q <= '0;
      idle_q          <= '0;
    end else if (soft_reset_i) begin
      hold_valid_q    <= 1'b0;
      started_q       <= 1'b0;
      expect_tone_q   <= '0;
      expect_symbol_q <= '0;
      idle_q          <= '0;
    end else begin
      // Load or empty the hold
      if (take) hold_valid_q <= 1'b1;
      else if (fifo_push) hold_valid_q <= 1'b0;

      // Count idle cycles
      // Clear the count while the next beat waits for room, so that a full FIFO never times the
      // packet out.
      if (take || !open_hold || (s_axis_data_tvalid && beat_own)) idle_q <= '0;
      else if (idle_q != '1) idle_q <= idle_q + TimeoutW'(1);

      // Track the expected indices
      if (close_o) begin
        started_q       <= 1'b0;
        expect_tone_q   <= '0;
        expect_symbol_q <= '0;
      end else if (take) begin
        started_q <= 1'b1;
        if (symbol_end) begin
          expect_tone_q   <= '0;
          expect_symbol_q <= expect_symbol_q + SymbolW'(1);
        end else begin
          expect_tone_q <= expect_tone_q + ToneW'(1);
        end
      end
    end
  end

  // Hold the newest beat
  always_ff @(posedge clk) begin
    if (take) hold_q <= beat_entry;
  end

  // Buffer the tones
  lgm_fifo #(
      .DEPTH(DataFifoDepth),
      .WIDTH(EntryW)
  ) u_fifo (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(soft_reset_i),
      .push_i (fifo_push),
      .wdata_i(fifo_wdata),
      .full_o (fifo_full),
      .pop_i  (pop_i),
      .rdata_o(fifo_rdata),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // Expose the FIFO head
  assign head_valid_o  = !fifo_empty;
  assign head_o        = data_entry_t'(fifo_rdata);
  assign fifo_empty_o  = fifo_empty;
  assign hold_valid_o  = hold_valid_q;

  // Report framing faults and stalls
  assign mal_order_o   = take && beat_order_error;
  assign mal_early_o   = take && s_axis_data_tlast && !open_malformed_i && !symbol_end;
  assign mal_no_last_o = close_by_tag && !open_malformed_i;
  assign mal_timeout_o = close_by_timeout && !open_malformed_i;
  assign dropped_o     = drop;
  assign stall_o       = s_axis_data_tvalid && !s_axis_data_tready && fifo_full && !soft_reset_i;

endmodule
