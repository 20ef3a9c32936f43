// Tone conservation and order proof
module lgm_formal_order
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned DEPTH = DataFifoDepth
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic choose_i,
    input logic take,
    input data_entry_t beat_entry,
    input logic [ToneW-1:0] beat_tone,
    input logic [SymbolW-1:0] beat_symbol,
    input logic [SlotW-1:0] data_ptr,
    input logic hold_valid,
    input data_entry_t hold_q,
    input logic fifo_push,
    input data_entry_t fifo_wdata,
    input logic [$clog2(DEPTH+1)-1:0] fifo_count,
    input logic [$clog2(DEPTH)-1:0] wr_ptr,
    input logic [$clog2(DEPTH)-1:0] rd_ptr,
    input logic [$clog2(DEPTH+1)-1:0] ram_count,
    input logic read_pending,
    input logic [1:0] head_count,
    input logic [1:0][$bits(data_entry_t)-1:0] head_data,
    input logic [$bits(data_entry_t)-1:0] ram_rdata,
    input logic ram_write,
    input logic ram_read,
    input logic [2:0] issue_valid,
    input issue_t tone_q1,
    input issue_t tone_q2,
    input issue_t tone_q3,
    input logic eq_valid_i,
    input eq_job_t eq_job_i
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned PendW = CountW + 1;
  localparam int unsigned Trackers = 2;

  // Fields that a tone keeps from the FIFO to the equalizer
  typedef struct packed {
    logic [SlotW-1:0]   slot;
    logic [3:0]         reason;
    logic [TagW-1:0]    tag;
    logic [SymbolW-1:0] symbol;
    logic [ToneW-1:0]   tone;
  } key_t;

  function automatic key_t key_of(input data_entry_t entry);
    return '{
        slot: entry.slot,
        reason: entry.reason,
        tag: entry.tag,
        symbol: entry.symbol,
        tone: entry.tone
    };
  endfunction

  function automatic logic index_erased(input logic [3:0] reason);
    return reason_is_erasure(reason) && (reason <= 4'(ReasonDataIndex));
  endfunction

  logic active;
  assign active = rst_ni && !soft_reset_i;

  // Count the tones between intake and the equalizer
  logic [PendW-1:0] pending_q;
  logic [PendW-1:0] issue_count;
  logic [PendW-1:0] stored;

  assign issue_count = PendW'(issue_valid[0]) + PendW'(issue_valid[1]) + PendW'(issue_valid[2])
      + PendW'(eq_valid_i);
  assign stored = PendW'(hold_valid) + PendW'(fifo_count) + issue_count;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) pending_q <= '0;
    else if (soft_reset_i) pending_q <= '0;
    else pending_q <= pending_q + PendW'(take) - PendW'(eq_valid_i);
  end

  // Follow one chosen beat and the beat taken after it
  logic [Trackers-1:0] taken_q;
  logic [Trackers-1:0] in_q;
  logic [Trackers-1:0][PendW-1:0] ahead_q;
  key_t [Trackers-1:0] key_q;
  logic [Trackers-1:0] tlast_q;
  logic [Trackers-1:0] last_q;
  logic [Trackers-1:0][ToneW-1:0] user_tone_q;
  logic [Trackers-1:0][SymbolW-1:0] user_symbol_q;
  logic [Trackers-1:0] in_ram_q;
  logic [Trackers-1:0][PtrW-1:0] addr_q;
  logic [Trackers-1:0] reading_q;

  logic [Trackers-1:0] capture;
  logic [Trackers-1:0] leave;
  logic [Trackers-1:0] at_hold;
  logic [Trackers-1:0] at_fifo;
  logic [Trackers-1:0][PendW-1:0] position;
  logic [Trackers-1:0] pushed_to_ram;
  key_t [Trackers-1:0] stage_key;
  logic [Trackers-1:0] stage_last;
  logic [Trackers-1:0][3:0] stage_reason;
  issue_t [2:0] stage_tone;

  assign stage_tone = {tone_q3, tone_q2, tone_q1};

  assign capture[0] = take && choose_i && !taken_q[0];
  assign capture[1] = take && taken_q[0] && !taken_q[1];

  for (genvar t = 0; t < Trackers; t++) begin : g_track
    assign leave[t] = in_q[t] && eq_valid_i && (ahead_q[t] == '0);
    assign at_hold[t] = in_q[t] && (ahead_q[t] == stored - PendW'(1)) && hold_valid;
    assign at_fifo[t] = in_q[t] && (ahead_q[t] >= issue_count)
        && (ahead_q[t] < issue_count + PendW'(fifo_count));
    assign position[t] = ahead_q[t] - issue_count;
    assign pushed_to_ram[t] = at_hold[t] && fifo_push && ram_write;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        taken_q[t]   <= 1'b0;
        in_q[t]      <= 1'b0;
        ahead_q[t]   <= '0;
        in_ram_q[t]  <= 1'b0;
        reading_q[t] <= 1'b0;
      end else if (soft_reset_i) begin
        taken_q[t]   <= 1'b0;
        in_q[t]      <= 1'b0;
        ahead_q[t]   <= '0;
        in_ram_q[t]  <= 1'b0;
        reading_q[t] <= 1'b0;
      end else begin
        if (capture[t]) begin
          taken_q[t] <= 1'b1;
          in_q[t]    <= 1'b1;
          ahead_q[t] <= pending_q - PendW'(eq_valid_i);
        end else if (leave[t]) begin
          in_q[t] <= 1'b0;
        end else if (in_q[t] && eq_valid_i) begin
          ahead_q[t] <= ahead_q[t] - PendW'(1);
        end

        // Remember where the beat went into the RAM, and forget it once that row is rewritten
        if (pushed_to_ram[t]) begin
          in_ram_q[t] <= 1'b1;
          addr_q[t]   <= wr_ptr;
        end else if (ram_write && (wr_ptr == addr_q[t])) begin
          in_ram_q[t] <= 1'b0;
        end
        reading_q[t] <= ram_read && in_ram_q[t] && (rd_ptr == addr_q[t]);
      end
    end

    always_ff @(posedge clk) begin
      if (capture[t]) begin
        key_q[t]         <= key_of(beat_entry);
        tlast_q[t]       <= beat_entry.last;
        last_q[t]        <= beat_entry.last;
        user_tone_q[t]   <= beat_tone;
        user_symbol_q[t] <= beat_symbol;
      end else if (at_hold[t] && fifo_push) begin
        last_q[t] <= fifo_wdata.last;
      end
    end

    // Return the remembered word from a RAM read of its row
    always @(posedge clk) begin
      if (active && read_pending && reading_q[t]) begin
        assume (key_of(data_entry_t'(ram_rdata)) == key_q[t]
                && (data_entry_t'(ram_rdata).last == last_q[t]));
      end
    end

    // Keep the tracked beat where the counts place it
    always @(posedge clk) begin
      if (active && in_q[t]) begin
        order_track_pending : assert (ahead_q[t] < pending_q);
        order_track_hold :
        assert ((ahead_q[t] != stored - PendW'(1)) || !hold_valid
                || ((key_of(hold_q) == key_q[t]) && (hold_q.last == last_q[t])));
        order_track_where : assert (at_hold[t] || (ahead_q[t] < issue_count + PendW'(fifo_count)));
        order_track_user :
        assert (((key_q[t].tone == user_tone_q[t]) && (key_q[t].symbol == user_symbol_q[t]))
                || (key_q[t].reason == 4'(ReasonDataIndex)));
        order_track_last : assert (!tlast_q[t] || last_q[t]);
        if (at_fifo[t] && (position[t] < PendW'(head_count))) begin
          order_track_head :
          assert ((key_of(data_entry_t'(head_data[position[t][0]])) == key_q[t])
                  && (data_entry_t'(head_data[position[t][0]]).last == last_q[t]));
        end
        if (at_fifo[t] && (position[t] == PendW'(head_count)) && read_pending) begin
          order_track_read : assert (reading_q[t]);
        end
        if (at_fifo[t] && (position[t] >= PendW'(head_count) + PendW'(read_pending))) begin
          order_track_ram :
          assert (in_ram_q[t] && (addr_q[t] == rd_ptr + PtrW'(position[t] - PendW'(head_count)
                                                            - PendW'(read_pending))));
        end
        if (ahead_q[t] < issue_count) begin
          order_track_issue :
          assert ((stage_key[t].tag == key_q[t].tag) && (stage_key[t].tone == key_q[t].tone)
                  && (stage_key[t].symbol == key_q[t].symbol)
                  && (stage_key[t].slot == key_q[t].slot) && (stage_last[t] == last_q[t])
                  && ((key_q[t].reason != 4'(ReasonDataIndex)) || index_erased(stage_reason[t])));
        end
      end
    end

    // Find the issue stage that holds the tracked beat, oldest first
    always_comb begin
      logic [PendW-1:0] count;
      count = '0;
      stage_key[t] = '0;
      stage_last[t] = 1'b0;
      stage_reason[t] = '0;
      if (eq_valid_i) begin
        if (count == ahead_q[t]) begin
          stage_key[t] = '{
              slot: SlotW'(eq_job_i.ctx),
              reason: eq_job_i.reason,
              tag: eq_job_i.tag,
              symbol: eq_job_i.symbol,
              tone: eq_job_i.tone
          };
          stage_last[t] = eq_job_i.last;
          stage_reason[t] = eq_job_i.reason;
        end
        count = count + PendW'(1);
      end
      for (int stage = 2; stage >= 0; stage--) begin
        if (issue_valid[stage]) begin
          if (count == ahead_q[t]) begin
            stage_key[t] = key_of(stage_tone[stage].entry);
            stage_last[t] = stage_tone[stage].entry.last;
            stage_reason[t] = stage_tone[stage].reason;
          end
          count = count + PendW'(1);
        end
      end
    end
  end

  // Relate the two tracked beats
  always @(posedge clk) begin
    if (active) begin
      order_pair_taken : assert ((!taken_q[1] || taken_q[0]) && (!in_q[0] || taken_q[0])
                                 && (!in_q[1] || taken_q[1]));
      order_pair_newest : assert (!in_q[0] || taken_q[1] || (ahead_q[0] == pending_q - PendW'(1)));
      order_pair_gone : assert (in_q[0] || !taken_q[0] || taken_q[1] || (pending_q == '0));
      order_pair_hold :
      assert (!taken_q[0] || taken_q[1] || last_q[0] || (at_hold[0] && (key_q[0].slot == data_ptr)));
      order_pair_ahead :
      assert (!in_q[1] || (in_q[0] ? (ahead_q[1] == ahead_q[0] + PendW'(1)) : (ahead_q[1] == '0)));
      order_pair_slot : assert (!taken_q[1] || last_q[0] || (key_q[1].slot == key_q[0].slot));
      order_pair_order : assert (!in_q[0] || !taken_q[1] || in_q[1]);
    end
  end

  // Check the tones that leave against the beats that were taken
  always @(posedge clk) begin
    if (active && eq_valid_i) begin
      order_no_extra : assert (pending_q != '0);
      if (leave[0]) begin
        order_tag : assert (eq_job_i.tag == key_q[0].tag);
        order_index :
        assert (((eq_job_i.tone == user_tone_q[0]) && (eq_job_i.symbol == user_symbol_q[0]))
                || index_erased(eq_job_i.reason));
        order_last : assert (!tlast_q[0] || eq_job_i.last);
      end
      if (leave[1] && !last_q[0]) order_packet : assert (eq_job_i.ctx == CtxW'(key_q[0].slot));
    end
  end

  // Check the FIFO bookkeeping
  always @(posedge clk) begin
    if (active) begin
      order_conserve : assert (pending_q == stored);
      order_fifo_count :
      assert ((PendW'(fifo_count) == PendW'(head_count) + PendW'(read_pending) + PendW'(ram_count))
              && (fifo_count <= CountW'(DEPTH)) && (head_count + 2'(read_pending) <= 2'd2)
              && ((ram_count == '0) || (head_count + 2'(read_pending) == 2'd2)));
      order_fifo_ptr : assert (PtrW'(ram_count) == wr_ptr - rd_ptr);
      order_hold_slot : assert (!hold_valid || hold_q.last || (hold_q.slot == data_ptr));
    end
  end

endmodule

bind lgm_formal_top lgm_formal_order u_order (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .soft_reset_i(soft_reset_i),
    .choose_i    (pick_i[0]),
    .take        (u_seq.u_data.take),
    .beat_entry  (u_seq.u_data.beat_entry),
    .beat_tone   (u_seq.u_data.beat_tone),
    .beat_symbol (u_seq.u_data.beat_symbol),
    .data_ptr    (u_seq.data_ptr_q),
    .hold_valid  (u_seq.u_data.hold_valid_q),
    .hold_q      (u_seq.u_data.hold_q),
    .fifo_push   (u_seq.u_data.fifo_push),
    .fifo_wdata  (u_seq.u_data.fifo_wdata),
    .fifo_count  (u_seq.u_data.u_fifo.count_o),
    .wr_ptr      (u_seq.u_data.u_fifo.g_ram.wr_ptr),
    .rd_ptr      (u_seq.u_data.u_fifo.g_ram.rd_ptr),
    .ram_count   (u_seq.u_data.u_fifo.g_ram.ram_count),
    .read_pending(u_seq.u_data.u_fifo.g_ram.read_pending),
    .head_count  (u_seq.u_data.u_fifo.g_ram.head_count),
    .head_data   (u_seq.u_data.u_fifo.g_ram.head_data),
    .ram_rdata   (u_seq.u_data.u_fifo.g_ram.ram_rdata),
    .ram_write   (u_seq.u_data.u_fifo.g_ram.ram_write),
    .ram_read    (u_seq.u_data.u_fifo.g_ram.ram_read),
    .issue_valid (u_seq.u_issue.valid_q),
    .tone_q1     (u_seq.u_issue.tone_q1),
    .tone_q2     (u_seq.u_issue.tone_q2),
    .tone_q3     (u_seq.u_issue.tone_q3),
    .eq_valid_i  (seq_eq_valid),
    .eq_job_i    (seq_eq_job)
);
