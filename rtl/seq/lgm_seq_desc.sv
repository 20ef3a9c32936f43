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
    output logic snap_write_o,
    output ctx_snap_t snap_new_o,
    output logic desc_new_valid_o,
    output logic [ToneW-1:0] desc_new_last_ru_end_o,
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

  // Entry checks, held until the slot is taken
  logic [RuSelW-1:0] ru_sel_q1;
  logic [MaxRus-1:0][ToneW-1:0] start_q1;
  logic [MaxRus-1:0][EndW-1:0] end_q1;
  logic [MaxRus-1:0] used_q1;
  logic streams_error_q1;
  logic chains_error_q1;
  logic range_error_q1;
  logic count_error_q1;
  logic mask_error_q1;
  logic policy_error_q1;
  logic tag_error_q1;
  logic stale_q;

  // Overlap stage
  logic [MaxRus-1:0] used_q2;
  logic [ToneW-1:0] last_ru_end_q3;
  logic overlap_q3;

  // Checks of the cycle
  logic accept;
  desc_t desc_in;
  ru_table_t table_in;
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

  // Take one descriptor at a time
  assign desc_busy_o = valid_q1 || valid_q2 || valid_q3;
  assign s_axis_desc_tready = intake_en_i && !soft_reset_i && !desc_busy_o;
  assign accept = s_axis_desc_tvalid && s_axis_desc_tready;

  assign desc_in = desc_t'(s_axis_desc_tdata);
  assign table_in = csr_seq_ru_tables_i[desc_in.ru_sel];

  // Check that the tag is free
  always_comb begin
    tag_in_use = 1'b0;
    for (int s = 0; s < NumContexts; s++) begin
      if (ctx_valid_i[s] && (ctx_tag_i[s] == s_axis_desc_tdata[DescTagLsb+:TagW])) begin
        tag_in_use = 1'b1;
      end
    end
  end

  // Count active chains
  always_comb begin
    active_chains = '0;
    for (int r = 0; r < MaxChains; r++) begin
      active_chains = active_chains + CountW'(desc_in.chain_mask[r] && ChainLanes[r]);
    end
  end

  // Check each RU entry
  always_comb begin
    for (int ru = 0; ru < MaxRus; ru++) begin
      entry_used[ru] = table_in[ru].valid && (ru < NUM_RUS);
      entry_end[ru] = EndW'(table_in[ru].start) + EndW'(table_in[ru].length_m1);
      entry_streams_bad[ru] = entry_used[ru]
          && ({1'b0, table_in[ru].streams_m1} >= StreamCountW'(NUM_STREAMS));
      entry_chains_bad[ru] = entry_used[ru] && (CountW'(table_in[ru].streams_m1) >= active_chains);
      entry_range_bad[ru] = entry_used[ru] && (entry_end[ru] >= desc_in.tone_count);
    end
  end

  // Snapshot the descriptor and registers
  always_comb begin
    snap_new_o          = '0;
    snap_new_o.desc     = desc_in;
    snap_new_o.ru_table = table_in;
    snap_new_o.cfg      = csr_seq_cfg_i;
    for (int ru = 0; ru < MaxRus; ru++) snap_new_o.ru_table[ru].valid = entry_used[ru];
  end

  assign snap_write_o = accept;

  // Register the entry checks
  always_ff @(posedge clk) begin
    if (accept) begin
      ru_sel_q1 <= desc_in.ru_sel;
      for (int ru = 0; ru < MaxRus; ru++) start_q1[ru] <= table_in[ru].start;
      end_q1 <= entry_end;
      used_q1 <= entry_used;
      streams_error_q1 <= |entry_streams_bad;
      chains_error_q1 <= |entry_chains_bad;
      range_error_q1 <= |entry_range_bad;
      count_error_q1 <= (desc_in.tone_count == '0) || (desc_in.tone_count > ToneCountW'(ToneLimit));
      mask_error_q1 <= (desc_in.chain_mask & ChainLanes) == '0;
      policy_error_q1 <= desc_in.policy == PolicyReserved;
      tag_error_q1 <= tag_in_use;
    end
  end

  // Note a later table write
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (soft_reset_i || accept) begin
      stale_q <= 1'b0;
    end else if (csr_seq_ru_written_i[ru_sel_q1]) begin
      stale_q <= 1'b1;
    end
  end

  // Compare every pair of used entries
  always_comb begin
    overlap = 1'b0;
    for (int a = 0; a < MaxRus; a++) begin
      for (int b = a + 1; b < MaxRus; b++) begin
        if (used_q2[a] && used_q2[b]
            && (end_q1[b][ToneW] || (start_q1[a] <= end_q1[b][ToneW-1:0]))
            && (end_q1[a][ToneW] || (start_q1[b] <= end_q1[a][ToneW-1:0]))) begin
          overlap = 1'b1;
        end
      end
    end
  end

  // Find the last RU end
  // Cut every end to ToneW bits, because an end past the last tone makes the packet malformed
  // anyway.
  always_comb begin
    for (int ru = 0; ru < MaxRus; ru++) max_tree[0][ru] = used_q2[ru] ? ToneW'(end_q1[ru]) : '0;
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

  // Register the overlap stage
  always_ff @(posedge clk) begin
    if (valid_q1) used_q2 <= used_q1;
    if (valid_q2) begin
      last_ru_end_q3 <= max_end;
      overlap_q3 <= overlap;
    end
  end

  // Advance the valids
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

  // Report the first malformed type
  always_comb begin
    desc_malformed_o = '0;
    if (count_error_q1) desc_malformed_o[MalToneCount] = 1'b1;
    else if (mask_error_q1) desc_malformed_o[MalChainMask] = 1'b1;
    else if (policy_error_q1) desc_malformed_o[MalPolicy] = 1'b1;
    else if (tag_error_q1) desc_malformed_o[MalTagInUse] = 1'b1;
    else if (overlap_q3 || streams_error_q1 || range_error_q1 || chains_error_q1) begin
      desc_malformed_o[MalRuTable] = 1'b1;
    end
    if (!valid_q3) desc_malformed_o = '0;
  end

  // Hand the packet its slot
  assign desc_new_valid_o = valid_q3;
  assign desc_new_last_ru_end_o = last_ru_end_q3;
  assign desc_new_stale_o = stale_q || csr_seq_ru_written_i[ru_sel_q1];

endmodule
