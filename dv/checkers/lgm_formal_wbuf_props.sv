// Weight bank properties in simulation
module lgm_formal_wbuf_props
  import lgm_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input bank_state_e [NumBanks-1:0] state_q,
    input logic [NumBanks-1:0] ram_we,
    input logic [NumBanks-1:0] wgen_write,
    input logic [NumBanks-1:0] ingest_write,
    input logic [NumBanks-1:0] eq_ok,
    input logic [NumBanks-1:0] back_ok,
    input logic eq_wbuf_rd_valid_i,
    input logic [0:0] eq_wbuf_rd_bank_i,
    input logic [WordW-1:0] wbuf_eq_rd_data_o,
    input logic wbuf_eq_rd_invalid_o
);

  logic active;
  logic unreadable;

  assign active = rst_ni && !soft_reset_i;
  assign unreadable = eq_wbuf_rd_valid_i && (state_q[eq_wbuf_rd_bank_i] != BankReady)
      && (state_q[eq_wbuf_rd_bank_i] != BankLive);

  // Bank exclusivity
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    bank_write_state :
    assert property (@(posedge clk) disable iff (!rst_ni) ram_we[b] |-> state_q[b] == BankWriting)
    else $error("lgm_formal_wbuf_props: write into bank %0d in state %0d", b, state_q[b]);

    bank_read_write :
    assert property (@(posedge clk) disable iff (!rst_ni)
        (!eq_ok[b] || (!ram_we[b] && !back_ok[b])) && (!back_ok[b] || !ingest_write[b]))
    else $error("lgm_formal_wbuf_props: bank %0d read in the cycle it is written", b);

    bank_one_access :
    assert property (@(posedge clk) disable iff (!active) $countones(
        {wgen_write[b], ingest_write[b], eq_ok[b], back_ok[b]}
    ) <= 1)
    else $error("lgm_formal_wbuf_props: two accesses to bank %0d", b);
  end

  bank_read_state :
  assert property (@(posedge clk) disable iff (!rst_ni)
      unreadable && !soft_reset_i ##1 !soft_reset_i [* WbufRdLat]
      |-> wbuf_eq_rd_invalid_o && (wbuf_eq_rd_data_o == '0))
  else $error("lgm_formal_wbuf_props: read of an unreadable bank returned a word");

endmodule

bind lgm_wbuf lgm_formal_wbuf_props u_lgm_formal_wbuf_props (
    .clk                 (clk),
    .rst_ni              (rst_ni),
    .soft_reset_i        (soft_reset_i),
    .state_q             (state_q),
    .ram_we              (ram_we),
    .wgen_write          (wgen_write),
    .ingest_write        (ingest_write),
    .eq_ok               (eq_ok),
    .back_ok             (back_ok),
    .eq_wbuf_rd_valid_i  (eq_wbuf_rd_valid_i),
    .eq_wbuf_rd_bank_i   (eq_wbuf_rd_bank_i),
    .wbuf_eq_rd_data_o   (wbuf_eq_rd_data_o),
    .wbuf_eq_rd_invalid_o(wbuf_eq_rd_invalid_o)
);
