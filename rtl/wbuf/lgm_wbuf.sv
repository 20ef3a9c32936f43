// Weight store
module lgm_wbuf
  import lgm_pkg::*;
#(
    parameter int unsigned WBUF_TONES = 4096
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic seq_wbuf_cmd_valid_i,
    input bank_cmd_t seq_wbuf_cmd_i,
    output bank_state_e [NumBanks-1:0] wbuf_all_state_o,
    output bank_tag_t [NumBanks-1:0] wbuf_all_tag_o,
    output logic [NumBanks-1:0][ToneCountW-1:0] wbuf_all_watermark_o,
    input logic ingest_wbuf_tag_valid_i,
    input logic [BankW-1:0] ingest_wbuf_tag_bank_i,
    input logic [MaxChains-1:0][ScaleW-1:0] ingest_wbuf_tag_scale_i,
    input noise_var_t [MaxChains-1:0] ingest_wbuf_tag_noise_i,
    input logic wgen_wbuf_wr_valid_i,
    input logic [BankW-1:0] wgen_wbuf_wr_bank_i,
    input logic [ToneW-1:0] wgen_wbuf_wr_addr_i,
    input wword_t wgen_wbuf_wr_data_i,
    input logic wgen_wbuf_wr_eoj_i,
    input logic wgen_wbuf_wr_dummy_i,
    input logic [TagW-1:0] wgen_wbuf_wr_tag_i,
    input logic ingest_wbuf_wr_valid_i,
    input logic [BankW-1:0] ingest_wbuf_wr_bank_i,
    input logic [ToneW-1:0] ingest_wbuf_wr_addr_i,
    input hword_t ingest_wbuf_wr_data_i,
    input logic ingest_wbuf_wr_eoj_i,
    input logic ingest_wbuf_rd_valid_i,
    input logic [BankW-1:0] ingest_wbuf_rd_bank_i,
    input logic [ToneW-1:0] ingest_wbuf_rd_addr_i,
    output logic [WordW-1:0] wbuf_ingest_rd_data_o,
    input logic eq_wbuf_rd_valid_i,
    input logic [BankW-1:0] eq_wbuf_rd_bank_i,
    input logic [ToneW-1:0] eq_wbuf_rd_addr_i,
    output logic [WordW-1:0] wbuf_eq_rd_data_o,
    output logic wbuf_eq_rd_invalid_o,
    output events_t wbuf_events_o
);

  localparam int unsigned AddrW = $clog2(WBUF_TONES);
  localparam int unsigned SliceW = 256;
  localparam int unsigned Slices = WordW / SliceW;
  localparam int unsigned RowDepth = 256;
  localparam int unsigned RowAddrW = $clog2(RowDepth);
  localparam int unsigned Rows = (WBUF_TONES > RowDepth) ? (WBUF_TONES + RowDepth - 1) / RowDepth
      : 1;
  localparam int unsigned RowW = (AddrW > RowAddrW) ? AddrW - RowAddrW : 1;

  // Check configuration
  if (WBUF_TONES < 2 || WBUF_TONES > (1 << ToneW)) begin : g_bad_tones
    $error("lgm_wbuf: WBUF_TONES must lie in 2..4096");
  end

  if (WordW % SliceW != 0) begin : g_bad_slices
    $error("lgm_wbuf: WordW must be a whole number of 256-bit slices");
  end

  if (WbufRdLat != 3) begin : g_bad_read_latency
    $error("lgm_wbuf: the read pipeline holds three stages, WbufRdLat must be 3");
  end

  // Bank state
  bank_state_e [NumBanks-1:0] state_q;
  bank_tag_t [NumBanks-1:0] tag_q;
  logic [NumBanks-1:0][ToneCountW-1:0] watermark_q;
  logic [NumBanks-1:0] holds_h_q;
  logic [NumBanks-1:0] bg_q;
  logic [NumBanks-1:0] discard_q;
  logic [NumBanks-1:0] drain_q;

  // Per-bank decoded accesses
  logic [NumBanks-1:0] cmd_hit;
  logic [NumBanks-1:0] tag_hit;
  logic [NumBanks-1:0] wgen_hit;
  logic [NumBanks-1:0] wgen_owner;
  logic [NumBanks-1:0] wgen_write;
  logic [NumBanks-1:0] wgen_eoj;
  logic [NumBanks-1:0] drain_end;
  logic [NumBanks-1:0] ingest_hit;
  logic [NumBanks-1:0] ingest_write;
  logic [NumBanks-1:0] ingest_eoj;
  logic [NumBanks-1:0] eq_hit;
  logic [NumBanks-1:0] eq_ok;
  logic [NumBanks-1:0] back_hit;
  logic [NumBanks-1:0] back_ok;
  logic [NumBanks-1:0] job_end;

  // Macro accesses
  logic [NumBanks-1:0] ram_en;
  logic [NumBanks-1:0] ram_we;
  logic [NumBanks-1:0][AddrW-1:0] ram_addr;
  logic [NumBanks-1:0][WordW-1:0] ram_wdata;
  logic [NumBanks-1:0][WordW-1:0] ram_wdata_q1;
  logic [NumBanks-1:0][WordW-1:0] ram_rdata;

  // Read pipeline
  logic eq_valid_q1;
  logic eq_ok_q1;
  logic [NumBanks-1:0] eq_pick_q1;
  logic [NumBanks-1:0] back_pick_q1;
  logic [Slices-1:0][NumBanks-1:0] eq_pick_q2;
  logic [Slices-1:0][NumBanks-1:0] back_pick_q2;
  logic eq_invalid_q2;
  logic eq_invalid_q3;
  logic [WordW-1:0] eq_data;
  logic [WordW-1:0] back_data;
  logic [WordW-1:0] eq_data_q3;
  logic [WordW-1:0] back_data_q3;

  function automatic logic addr_in_range(input logic [ToneW-1:0] addr);
    return {1'b0, addr} < ToneCountW'(WBUF_TONES);
  endfunction

  function automatic logic readable(input bank_state_e state);
    return (state == BankReady) || (state == BankLive);
  endfunction

  // Decode accesses per bank
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      cmd_hit[b] = seq_wbuf_cmd_valid_i && (seq_wbuf_cmd_i.bank == 1'(b));
      tag_hit[b] = ingest_wbuf_tag_valid_i && (ingest_wbuf_tag_bank_i == 1'(b));

      // Take a weight write only from the bank's owner, and drop the writes of a discarded build
      // up to its end of job while a new job holds the bank. The drain also covers a new owner
      // that carries the discarded build's packet tag again.
      wgen_hit[b] = wgen_wbuf_wr_valid_i && (wgen_wbuf_wr_bank_i == 1'(b));
      wgen_owner[b] = (state_q[b] == BankWriting) && (wgen_wbuf_wr_tag_i == tag_q[b].src_tag)
          && !drain_q[b];
      wgen_write[b] = wgen_hit[b] && wgen_owner[b] && !wgen_wbuf_wr_dummy_i &&
          addr_in_range(wgen_wbuf_wr_addr_i);
      wgen_eoj[b] = wgen_hit[b] && wgen_owner[b] && wgen_wbuf_wr_eoj_i;
      drain_end[b] = wgen_hit[b] && wgen_wbuf_wr_eoj_i && drain_q[b];

      // Ingest sends eoj without valid to close a store that held no tones.
      ingest_hit[b] = (ingest_wbuf_wr_valid_i || ingest_wbuf_wr_eoj_i)
          && (ingest_wbuf_wr_bank_i == 1'(b));
      ingest_write[b] = ingest_hit[b] && ingest_wbuf_wr_valid_i && (state_q[b] == BankWriting)
          && !bg_q[b] && addr_in_range(ingest_wbuf_wr_addr_i);
      ingest_eoj[b] = ingest_hit[b] && ingest_wbuf_wr_eoj_i && (state_q[b] == BankWriting)
          && !bg_q[b];

      eq_hit[b] = eq_wbuf_rd_valid_i && (eq_wbuf_rd_bank_i == 1'(b));
      eq_ok[b] = eq_hit[b] && readable(state_q[b]) && !holds_h_q[b] &&
          ({1'b0, eq_wbuf_rd_addr_i} < watermark_q[b]);

      back_hit[b] = ingest_wbuf_rd_valid_i && (ingest_wbuf_rd_bank_i == 1'(b));
      back_ok[b] = back_hit[b] && (state_q[b] == BankWriting) && bg_q[b] &&
          addr_in_range(ingest_wbuf_rd_addr_i);

      job_end[b] = wgen_eoj[b] || ingest_eoj[b];
    end
  end

  // Steer accesses, writes first
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      ram_en[b] = wgen_write[b] || ingest_write[b] || eq_ok[b] || back_ok[b];
      ram_we[b] = wgen_write[b] || ingest_write[b];
      if (wgen_write[b]) begin
        ram_addr[b] = AddrW'(wgen_wbuf_wr_addr_i);
      end else if (ingest_write[b]) begin
        ram_addr[b] = AddrW'(ingest_wbuf_wr_addr_i);
      end else if (eq_ok[b]) begin
        ram_addr[b] = AddrW'(eq_wbuf_rd_addr_i);
      end else begin
        ram_addr[b] = AddrW'(ingest_wbuf_rd_addr_i);
      end
      ram_wdata[b] = wgen_write[b] ? WordW'(wgen_wbuf_wr_data_i) : WordW'(ingest_wbuf_wr_data_i);
    end
  end

  // Register the write data
  always_ff @(posedge clk) begin
    ram_wdata_q1 <= ram_wdata;
  end

  // Update bank state
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[b]     <= BankFree;
        tag_q[b]       <= '0;
        watermark_q[b] <= '0;
        holds_h_q[b]   <= 1'b0;
        bg_q[b]        <= 1'b0;
        discard_q[b]   <= 1'b0;
        drain_q[b]     <= 1'b0;
      end else if (soft_reset_i) begin
        state_q[b]     <= BankFree;
        tag_q[b]       <= '0;
        watermark_q[b] <= '0;
        holds_h_q[b]   <= 1'b0;
        bg_q[b]        <= 1'b0;
        discard_q[b]   <= 1'b0;
        drain_q[b]     <= 1'b0;
      end else begin
        // Fill the tag scales
        if (tag_hit[b] && (state_q[b] == BankWriting)) begin
          tag_q[b].scale     <= ingest_wbuf_tag_scale_i;
          tag_q[b].noise_eff <= ingest_wbuf_tag_noise_i;
        end

        // Advance the watermark
        if (wgen_write[b]) begin
          watermark_q[b] <= ToneCountW'(wgen_wbuf_wr_addr_i) + ToneCountW'(1);
        end else if (ingest_write[b]) begin
          watermark_q[b] <= ToneCountW'(ingest_wbuf_wr_addr_i) + ToneCountW'(1);
          holds_h_q[b]   <= 1'b1;
        end

        if (drain_end[b]) drain_q[b] <= 1'b0;

        // Close the job
        if (job_end[b]) begin
          state_q[b]   <= discard_q[b] ? BankFree : BankReady;
          discard_q[b] <= 1'b0;
          bg_q[b]      <= 1'b0;
          if (wgen_eoj[b] && bg_q[b]) holds_h_q[b] <= 1'b0;
        end

        // Apply the command last
        if (cmd_hit[b]) begin
          unique case (seq_wbuf_cmd_i.op)
            BankCmdClaim: begin
              if (state_q[b] == BankFree) begin
                state_q[b]     <= BankWriting;
                tag_q[b]       <= seq_wbuf_cmd_i.tag;
                watermark_q[b] <= '0;
                holds_h_q[b]   <= 1'b0;
                bg_q[b]        <= 1'b0;
                discard_q[b]   <= 1'b0;
                // Rebuild a ready bank
              end else if (state_q[b] == BankReady) begin
                state_q[b]          <= BankWriting;
                tag_q[b].clean      <= seq_wbuf_cmd_i.tag.clean;
                tag_q[b].src_tag    <= seq_wbuf_cmd_i.tag.src_tag;
                tag_q[b].tone_count <= seq_wbuf_cmd_i.tag.tone_count;
                tag_q[b].chain_mask <= seq_wbuf_cmd_i.tag.chain_mask;
                tag_q[b].ru_sel     <= seq_wbuf_cmd_i.tag.ru_sel;
                tag_q[b].policy     <= seq_wbuf_cmd_i.tag.policy;
                tag_q[b].nw_code    <= seq_wbuf_cmd_i.tag.nw_code;
                watermark_q[b]      <= '0;
                bg_q[b]             <= 1'b1;
                discard_q[b]        <= 1'b0;
                // Take over a discarded weight build
              end else if ((state_q[b] == BankWriting) && discard_q[b]) begin
                state_q[b]     <= BankWriting;
                tag_q[b]       <= seq_wbuf_cmd_i.tag;
                watermark_q[b] <= '0;
                holds_h_q[b]   <= 1'b0;
                bg_q[b]        <= 1'b0;
                discard_q[b]   <= 1'b0;
                drain_q[b]     <= !(wgen_hit[b] && wgen_wbuf_wr_eoj_i);
              end
            end
            BankCmdLive: begin
              if (state_q[b] == BankReady) state_q[b] <= BankLive;
            end
            BankCmdRelease: begin
              state_q[b]   <= BankFree;
              holds_h_q[b] <= 1'b0;
              bg_q[b]      <= 1'b0;
              discard_q[b] <= 1'b0;
            end
            default: begin
              // Drop at end of job
              if (state_q[b] == BankWriting) begin
                if (job_end[b]) state_q[b] <= BankFree;
                else discard_q[b] <= 1'b1;
              end else if (state_q[b] == BankReady) begin
                state_q[b] <= BankFree;
              end
            end
          endcase
        end
      end
    end

    if (Rows == 1) begin : g_one_row
      logic ram_en_q1;
      logic ram_we_q1;
      logic [AddrW-1:0] ram_addr_q1;

      // Register the macro controls
      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          ram_en_q1 <= 1'b0;
          ram_we_q1 <= 1'b0;
        end else begin
          ram_en_q1 <= ram_en[b];
          ram_we_q1 <= ram_we[b];
        end
      end

      always_ff @(posedge clk) begin
        ram_addr_q1 <= ram_addr[b];
      end

      lgm_ram_1p #(
          .DEPTH(WBUF_TONES),
          .WIDTH(WordW)
      ) u_ram (
          .clk    (clk),
          .rst_ni (rst_ni),
          .en_i   (ram_en_q1),
          .we_i   (ram_we_q1),
          .addr_i (ram_addr_q1),
          .wdata_i(ram_wdata_q1[b]),
          .rdata_o(ram_rdata[b])
      );

    end else begin : g_rows
      logic [Rows-1:0] row_en_q1;
      logic [Rows-1:0] row_we_q1;
      logic [Rows-1:0][RowAddrW-1:0] row_addr_q1;
      logic [Rows-1:0][WordW-1:0] row_rdata;
      logic row_read_q1;

      // Copy the controls per row
      // One set of control registers would drive all 64 macros of a bank at 4,096 tones. Each
      // row keeps its own copy beside its macros, and keep stops synthesis from merging them.
      for (genvar r = 0; r < Rows; r++) begin : g_row_ctrl
        (* keep *)
        always_ff @(posedge clk or negedge rst_ni) begin
          if (!rst_ni) begin
            row_en_q1[r] <= 1'b0;
            row_we_q1[r] <= 1'b0;
          end else begin
            row_en_q1[r] <= ram_en[b] && (ram_addr[b][AddrW-1:RowAddrW] == RowW'(r));
            row_we_q1[r] <= ram_we[b];
          end
        end

        (* keep *)
        always_ff @(posedge clk) begin
          row_addr_q1[r] <= ram_addr[b][RowAddrW-1:0];
        end

        lgm_ram_1p #(
            .DEPTH(RowDepth),
            .WIDTH(WordW)
        ) u_ram (
            .clk    (clk),
            .rst_ni (rst_ni),
            .en_i   (row_en_q1[r]),
            .we_i   (row_we_q1[r]),
            .addr_i (row_addr_q1[r]),
            .wdata_i(ram_wdata_q1[b]),
            .rdata_o(row_rdata[r])
        );
      end

      assign row_read_q1 = (row_en_q1 != '0) && !row_we_q1[0];

      // Select the row per slice
      for (genvar c = 0; c < Slices; c++) begin : g_col_select
        logic [Rows-1:0] col_row_q2;

        (* keep *)
        always_ff @(posedge clk or negedge rst_ni) begin
          if (!rst_ni) col_row_q2 <= '0;
          else if (row_read_q1) col_row_q2 <= row_en_q1;
        end

        always_comb begin
          ram_rdata[b][SliceW*c+:SliceW] = '0;
          for (int r = 0; r < Rows; r++) begin
            ram_rdata[b][SliceW*c+:SliceW] = ram_rdata[b][SliceW*c+:SliceW]
                | ({SliceW{col_row_q2[r]}} & row_rdata[r][SliceW*c+:SliceW]);
          end
        end
      end
    end

  end

  // Track the reads
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_valid_q1   <= 1'b0;
      eq_ok_q1      <= 1'b0;
      eq_pick_q1    <= '0;
      eq_invalid_q2 <= 1'b0;
      eq_invalid_q3 <= 1'b0;
      back_pick_q1  <= '0;
    end else if (soft_reset_i) begin
      eq_valid_q1   <= 1'b0;
      eq_ok_q1      <= 1'b0;
      eq_pick_q1    <= '0;
      eq_invalid_q2 <= 1'b0;
      eq_invalid_q3 <= 1'b0;
      back_pick_q1  <= '0;
    end else begin
      eq_valid_q1   <= eq_wbuf_rd_valid_i;
      eq_ok_q1      <= |eq_ok;
      eq_pick_q1    <= eq_ok;
      eq_invalid_q2 <= eq_valid_q1 && !eq_ok_q1;
      eq_invalid_q3 <= eq_invalid_q2;
      back_pick_q1  <= back_ok;
    end
  end

  // Copy the bank picks per slice
  // Each 256-bit slice has its own pick registers beside its macros to limit their load, and
  // keep stops synthesis from merging the copies.
  (* keep *)
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_pick_q2   <= '0;
      back_pick_q2 <= '0;
    end else if (soft_reset_i) begin
      eq_pick_q2   <= '0;
      back_pick_q2 <= '0;
    end else begin
      eq_pick_q2   <= {Slices{eq_pick_q1}};
      back_pick_q2 <= {Slices{back_pick_q1}};
    end
  end

  // Select the read data
  always_comb begin
    eq_data   = '0;
    back_data = '0;
    for (int s = 0; s < Slices; s++) begin
      for (int b = 0; b < NumBanks; b++) begin
        eq_data[SliceW*s+:SliceW] = eq_data[SliceW*s+:SliceW]
            | ({SliceW{eq_pick_q2[s][b]}} & ram_rdata[b][SliceW*s+:SliceW]);
        back_data[SliceW*s+:SliceW] = back_data[SliceW*s+:SliceW]
            | ({SliceW{back_pick_q2[s][b]}} & ram_rdata[b][SliceW*s+:SliceW]);
      end
    end
  end

  // Register the read data
  always_ff @(posedge clk) begin
    eq_data_q3   <= eq_data;
    back_data_q3 <= back_data;
  end

  assign wbuf_eq_rd_data_o     = eq_data_q3;
  assign wbuf_ingest_rd_data_o = back_data_q3;
  assign wbuf_eq_rd_invalid_o  = eq_invalid_q3;
  assign wbuf_all_state_o      = state_q;
  assign wbuf_all_tag_o        = tag_q;
  assign wbuf_all_watermark_o  = watermark_q;

  // Report invalid reads
  always_comb begin
    wbuf_events_o                   = '0;
    wbuf_events_o.bank_read_invalid = eq_invalid_q3;
  end

endmodule
