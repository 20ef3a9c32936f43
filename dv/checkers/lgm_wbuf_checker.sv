// Weight store checker
module lgm_wbuf_checker
  import lgm_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic seq_wbuf_cmd_valid_i,
    // Only the operation and the bank of a command are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_cmd_t seq_wbuf_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input bank_state_e [NumBanks-1:0] state_q,
    input logic [NumBanks-1:0] bg_q,
    input logic [NumBanks-1:0] holds_h_q,
    input logic [NumBanks-1:0] discard_q,
    input logic [NumBanks-1:0] drain_q,
    // Only the packet tag of a bank's tag is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_tag_t [NumBanks-1:0] tag_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ingest_wbuf_tag_valid_i,
    input logic [0:0] ingest_wbuf_tag_bank_i,
    input logic wgen_wbuf_wr_valid_i,
    input logic [0:0] wgen_wbuf_wr_bank_i,
    input logic [TagW-1:0] wgen_wbuf_wr_tag_i,
    input logic ingest_wbuf_wr_valid_i,
    input logic [0:0] ingest_wbuf_wr_bank_i,
    input logic ingest_wbuf_rd_valid_i,
    input logic [0:0] ingest_wbuf_rd_bank_i,
    input logic [NumBanks-1:0] wgen_write,
    input logic [NumBanks-1:0] ingest_write,
    input logic [NumBanks-1:0] eq_ok,
    input logic [NumBanks-1:0] back_ok,
    input logic eq_wbuf_rd_valid_i,
    input logic [0:0] eq_wbuf_rd_bank_i,
    input logic wbuf_eq_rd_invalid_o
);

  logic active;

  assign active = rst_ni && !soft_reset_i;

  // Writes land only in a writing bank
  assert property (@(posedge clk) disable iff (!active)
      wgen_wbuf_wr_valid_i |-> (state_q[wgen_wbuf_wr_bank_i] == BankWriting)
      || drain_q[wgen_wbuf_wr_bank_i])
  else
    $error(
        "lgm_wbuf_checker: wgen write to bank %0d in state %0d",
        wgen_wbuf_wr_bank_i,
        state_q[wgen_wbuf_wr_bank_i]
    );

  // Writes outside a drain come from the job that owns the bank
  assert property (@(posedge clk) disable iff (!active)
      wgen_wbuf_wr_valid_i && (state_q[wgen_wbuf_wr_bank_i] == BankWriting)
      && !drain_q[wgen_wbuf_wr_bank_i] |-> wgen_wbuf_wr_tag_i == tag_q[wgen_wbuf_wr_bank_i].src_tag)
  else
    $error(
        "lgm_wbuf_checker: write of tag %0d to bank %0d owned by tag %0d",
        wgen_wbuf_wr_tag_i,
        wgen_wbuf_wr_bank_i,
        tag_q[wgen_wbuf_wr_bank_i].src_tag
    );

  assert property (@(posedge clk) disable iff (!active)
      ingest_wbuf_wr_valid_i |-> (state_q[ingest_wbuf_wr_bank_i] == BankWriting)
      && !bg_q[ingest_wbuf_wr_bank_i])
  else
    $error("lgm_wbuf_checker: H write to bank %0d not claimed for a store", ingest_wbuf_wr_bank_i);

  assert property (@(posedge clk) disable iff (!active)
      ingest_wbuf_tag_valid_i |-> state_q[ingest_wbuf_tag_bank_i] == BankWriting)
  else $error("lgm_wbuf_checker: tag write to bank %0d not writing", ingest_wbuf_tag_bank_i);

  // Read-back only during a background build
  assert property (@(posedge clk) disable iff (!active)
      ingest_wbuf_rd_valid_i |-> (state_q[ingest_wbuf_rd_bank_i] == BankWriting)
      && bg_q[ingest_wbuf_rd_bank_i])
  else $error("lgm_wbuf_checker: read-back of bank %0d outside a build", ingest_wbuf_rd_bank_i);

  // One access per bank and cycle
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!active) $countones(
        {wgen_write[b], ingest_write[b], eq_ok[b], back_ok[b]}
    ) <= 1)
    else $error("lgm_wbuf_checker: access collision on bank %0d", b);

    assert property (@(posedge clk) disable iff (!active)
        !(ingest_wbuf_rd_valid_i && (ingest_wbuf_rd_bank_i == 1'(b)) && wgen_wbuf_wr_valid_i
          && (wgen_wbuf_wr_bank_i == 1'(b))))
    else $error("lgm_wbuf_checker: read-back and weight write meet on bank %0d", b);
  end

  // A valid equalizer read comes from a readable bank
  assert property (@(posedge clk) disable iff (!active)
      eq_wbuf_rd_valid_i && (state_q[eq_wbuf_rd_bank_i] != BankReady)
      && (state_q[eq_wbuf_rd_bank_i] != BankLive) |-> ##WbufRdLat wbuf_eq_rd_invalid_o)
  else $error("lgm_wbuf_checker: read of an unreadable bank returned data");

  // Commands fit the bank state
  assert property (@(posedge clk) disable iff (!active)
      seq_wbuf_cmd_valid_i && (seq_wbuf_cmd_i.op == BankCmdClaim)
      |-> (state_q[seq_wbuf_cmd_i.bank] == BankFree) || (state_q[seq_wbuf_cmd_i.bank] == BankReady)
      || ((state_q[seq_wbuf_cmd_i.bank] == BankWriting) && discard_q[seq_wbuf_cmd_i.bank]))
  else
    $error(
        "lgm_wbuf_checker: claim of bank %0d in state %0d",
        seq_wbuf_cmd_i.bank,
        state_q[seq_wbuf_cmd_i.bank]
    );

  assert property (@(posedge clk) disable iff (!active)
      seq_wbuf_cmd_valid_i && (seq_wbuf_cmd_i.op == BankCmdClaim)
      && (state_q[seq_wbuf_cmd_i.bank] == BankReady) |-> holds_h_q[seq_wbuf_cmd_i.bank])
  else $error("lgm_wbuf_checker: build claimed on bank %0d without stored H", seq_wbuf_cmd_i.bank);

  // One discarded build drains per bank
  assert property (@(posedge clk) disable iff (!active)
      seq_wbuf_cmd_valid_i && (seq_wbuf_cmd_i.op == BankCmdClaim)
      && (state_q[seq_wbuf_cmd_i.bank] == BankWriting) |-> !drain_q[seq_wbuf_cmd_i.bank])
  else
    $error(
        "lgm_wbuf_checker: bank %0d taken over while an earlier build drains", seq_wbuf_cmd_i.bank
    );

  assert property (@(posedge clk) disable iff (!active)
      seq_wbuf_cmd_valid_i && (seq_wbuf_cmd_i.op == BankCmdLive)
      |-> state_q[seq_wbuf_cmd_i.bank] == BankReady)
  else $error("lgm_wbuf_checker: live of bank %0d not ready", seq_wbuf_cmd_i.bank);

  assert property (@(posedge clk) disable iff (!active)
      seq_wbuf_cmd_valid_i && (seq_wbuf_cmd_i.op == BankCmdDiscard)
      |-> (state_q[seq_wbuf_cmd_i.bank] == BankWriting) || (state_q[seq_wbuf_cmd_i.bank] == BankReady))
  else
    $error(
        "lgm_wbuf_checker: discard of bank %0d in state %0d",
        seq_wbuf_cmd_i.bank,
        state_q[seq_wbuf_cmd_i.bank]
    );

endmodule

bind lgm_wbuf lgm_wbuf_checker u_lgm_wbuf_checker (
    .clk                    (clk),
    .rst_ni                 (rst_ni),
    .soft_reset_i           (soft_reset_i),
    .seq_wbuf_cmd_valid_i   (seq_wbuf_cmd_valid_i),
    .seq_wbuf_cmd_i         (seq_wbuf_cmd_i),
    .state_q                (state_q),
    .bg_q                   (bg_q),
    .holds_h_q              (holds_h_q),
    .discard_q              (discard_q),
    .drain_q                (drain_q),
    .tag_q                  (tag_q),
    .ingest_wbuf_tag_valid_i(ingest_wbuf_tag_valid_i),
    .ingest_wbuf_tag_bank_i (ingest_wbuf_tag_bank_i),
    .wgen_wbuf_wr_valid_i   (wgen_wbuf_wr_valid_i),
    .wgen_wbuf_wr_bank_i    (wgen_wbuf_wr_bank_i),
    .wgen_wbuf_wr_tag_i     (wgen_wbuf_wr_tag_i),
    .ingest_wbuf_wr_valid_i (ingest_wbuf_wr_valid_i),
    .ingest_wbuf_wr_bank_i  (ingest_wbuf_wr_bank_i),
    .ingest_wbuf_rd_valid_i (ingest_wbuf_rd_valid_i),
    .ingest_wbuf_rd_bank_i  (ingest_wbuf_rd_bank_i),
    .wgen_write             (wgen_write),
    .ingest_write           (ingest_write),
    .eq_ok                  (eq_ok),
    .back_ok                (back_ok),
    .eq_wbuf_rd_valid_i     (eq_wbuf_rd_valid_i),
    .eq_wbuf_rd_bank_i      (eq_wbuf_rd_bank_i),
    .wbuf_eq_rd_invalid_o   (wbuf_eq_rd_invalid_o)
);
