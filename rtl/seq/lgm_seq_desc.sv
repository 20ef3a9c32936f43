// Descriptor intake and validation
module lgm_seq_desc
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_TONES = 4096,
    parameter int unsigned NUM_RUS = 16,
    parameter int unsigned WBUF_TONES = 4096
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic intake_en_i,
    input logic s_axis_desc_tvalid,
    output logic s_axis_desc_tready,
    input logic [DescDataW-1:0] s_axis_desc_tdata,
    input cfg_t csr_seq_cfg_i,
    input ru_table_t [NumRuTables-1:0] csr_seq_ru_tables_i,
    input logic [NumRuTables-1:0] csr_seq_ru_written_i,
    input logic [NumContexts-1:0] ctx_valid_i,
    input logic [NumContexts-1:0][TagW-1:0] ctx_tag_i,
    output logic desc_busy_o,
    output logic desc_new_valid_o,
    output ctx_snap_t desc_new_o,
    output logic desc_new_stale_o,
    output logic [NumMalformed-1:0] desc_malformed_o
);

  localparam int unsigned ToneLimit = (MAX_TONES < WBUF_TONES) ? MAX_TONES : WBUF_TONES;
  localparam int unsigned EndW = ToneW + 1;
  localparam int unsigned CountW = $clog2(MaxChains + 1);
  localparam int unsigned TreeLevels = $clog2(MaxRus);
  localparam logic [MaxChains-1:0] ChainLanes = MaxChains'((1 << NUM_CHAINS) - 1);

  // Pipeline valids
  logic valid_q1;
  logic valid_q2;
  logic valid_q3;

  // Snapshot stage
  desc_t desc_q1;
  cfg_t cfg_q1;
  ru_table_t table_q1;
  logic stale_q;

  // Entry range stage
  ctx_snap_t snap_q2;
  logic [MaxRus-1:0][EndW-1:0] end_q2;
  logic [MaxRus-1:0] used_q2;
  logic streams_error_q2;
  logic chains_error_q2;
  logic range_error_q2;
  logic count_error_q2;
  logic mask_error_q2;
  logic policy_error_q2;

  // Overlap stage
  ctx_snap_t snap_q3;
  logic table_error_q3;
  logic count_error_q3;
  logic mask_error_q3;
  logic policy_error_q3;
  logic tag_error_q1;
  logic tag_error_q2;
  logic tag_error_q3;

  logic accept;
  logic [CountW-1:0] active_chains;
  logic [MaxRus-1:0][EndW-1:0] entry_end;
  logic [MaxRus-1:0] entry_used;
  logic [MaxRus-1:0] entry_streams_bad;
  logic [MaxRus-1:0] entry_chains_bad;
  logic [MaxRus-1:0] entry_range_bad;
  logic overlap;
  logic [TreeLevels:0][MaxRus-1:0][ToneW-1:0] max_tree;
  logic [ToneW-1:0] max_end;
  logic tag_in_use;

  assign desc_busy_o = valid_q1 || valid_q2 || valid_q3;
  assign s_axis_desc_tready = intake_en_i && !soft_reset_i && !desc_busy_o;
  assign accept = s_axis_desc_tvalid && s_axis_desc_tready;

  // Check the tag against packets in flight at acceptance
  always_comb begin
    tag_in_use = 1'b0;
    for (int s = 0; s < NumContexts; s++) begin
      if (ctx_valid_i[s] && (ctx_tag_i[s] == s_axis_desc_tdata[DescTagLsb+:TagW])) begin
        tag_in_use = 1'b1;
      end
    end
  end

  // Snapshot the descriptor with the registers it uses
  always_ff @(posedge clk) begin
    if (accept) begin
      tag_error_q1 <= tag_in_use;
      desc_q1 <= desc_t'(s_axis_desc_tdata);
      cfg_q1 <= csr_seq_cfg_i;
      table_q1 <= csr_seq_ru_tables_i[s_axis_desc_tdata[DescRuSelLsb+:2]];
    end
  end

  // Note a write to the packet's table after its snapshot, whose pulse comes with the new value
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (soft_reset_i || accept) begin
      stale_q <= 1'b0;
    end else if (csr_seq_ru_written_i[desc_q1.ru_sel]) begin
      stale_q <= 1'b1;
    end
  end

  // Count active chains
  always_comb begin
    active_chains = '0;
    for (int r = 0; r < MaxChains; r++) begin
      active_chains = active_chains + CountW'(desc_q1.chain_mask[r] && ChainLanes[r]);
    end
  end

  // Check each RU entry on its own
  always_comb begin
    for (int ru = 0; ru < MaxRus; ru++) begin
      entry_used[ru] = table_q1[ru].valid && (ru < NUM_RUS);
      entry_end[ru] = EndW'(table_q1[ru].start) + EndW'(table_q1[ru].length_m1);
      entry_streams_bad[ru] = entry_used[ru]
          && ({1'b0, table_q1[ru].streams_m1} >= 3'(NUM_STREAMS));
      entry_chains_bad[ru] = entry_used[ru] && (CountW'(table_q1[ru].streams_m1) >= active_chains);
      entry_range_bad[ru] = entry_used[ru] && (entry_end[ru] >= desc_q1.tone_count);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      snap_q2.malformed   <= 1'b0;
      snap_q2.desc        <= desc_q1;
      snap_q2.ru_table    <= table_q1;
      snap_q2.last_ru_end <= '0;
      snap_q2.cfg         <= cfg_q1;
      for (int ru = 0; ru < MaxRus; ru++) begin
        snap_q2.ru_table[ru].valid <= entry_used[ru];
      end
      end_q2 <= entry_end;
      used_q2 <= entry_used;
      streams_error_q2 <= |entry_streams_bad;
      chains_error_q2 <= |entry_chains_bad;
      range_error_q2 <= |entry_range_bad;
      count_error_q2 <= (desc_q1.tone_count == '0) || (desc_q1.tone_count > ToneCountW'(ToneLimit));
      mask_error_q2 <= (desc_q1.chain_mask & ChainLanes) == '0;
      policy_error_q2 <= desc_q1.policy == PolicyReserved;
      tag_error_q2 <= tag_error_q1;
    end
  end

  // Compare every pair of used entries
  always_comb begin
    overlap = 1'b0;
    for (int a = 0; a < MaxRus; a++) begin
      for (int b = a + 1; b < MaxRus; b++) begin
        if (used_q2[a] && used_q2[b]
            && (EndW'(snap_q2.ru_table[a].start) <= end_q2[b])
            && (EndW'(snap_q2.ru_table[b].start) <= end_q2[a])) begin
          overlap = 1'b1;
        end
      end
    end
  end

  // Find the end of the last RU with a balanced tree of pairwise maxima, where an end past
  // the last tone makes the packet malformed anyway
  always_comb begin
    for (int ru = 0; ru < MaxRus; ru++) max_tree[0][ru] = used_q2[ru] ? ToneW'(end_q2[ru]) : '0;
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int node = 0; node < MaxRus; node++) begin
        max_tree[level][node] = '0;
        if (node < (MaxRus >> level)) begin
          max_tree[level][node] = (max_tree[level-1][2*node] > max_tree[level-1][2*node+1])
              ? max_tree[level-1][2*node] : max_tree[level-1][2*node+1];
        end
      end
    end
    max_end = max_tree[TreeLevels][0];
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      snap_q3 <= snap_q2;
      snap_q3.last_ru_end <= max_end;
      table_error_q3 <= overlap || streams_error_q2 || range_error_q2 || chains_error_q2;
      count_error_q3 <= count_error_q2;
      mask_error_q3 <= mask_error_q2;
      policy_error_q3 <= policy_error_q2;
      tag_error_q3 <= tag_error_q2;
    end
  end

  // Advance the pipeline, one descriptor at a time
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
    end else if (soft_reset_i) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
    end else begin
      valid_q1 <= accept;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
    end
  end

  // Report the first malformed type in counter order
  always_comb begin
    desc_malformed_o = '0;
    if (count_error_q3) desc_malformed_o[MalToneCount] = 1'b1;
    else if (mask_error_q3) desc_malformed_o[MalChainMask] = 1'b1;
    else if (policy_error_q3) desc_malformed_o[MalPolicy] = 1'b1;
    else if (tag_error_q3) desc_malformed_o[MalTagInUse] = 1'b1;
    else if (table_error_q3) desc_malformed_o[MalRuTable] = 1'b1;
    if (!valid_q3) desc_malformed_o = '0;
  end

  // Hand the packet to a context slot
  assign desc_new_valid_o = valid_q3;
  assign desc_new_stale_o = stale_q || csr_seq_ru_written_i[desc_q1.ru_sel];

  always_comb begin
    desc_new_o           = snap_q3;
    desc_new_o.malformed = |desc_malformed_o;
  end

endmodule
