// Weight bank access proof
module lgm_formal_bank
  import lgm_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input bank_state_e [NumBanks-1:0] state_q,
    input logic [NumBanks-1:0] ram_we,
    input logic [NumBanks-1:0] ingest_write,
    input logic [NumBanks-1:0] eq_ok,
    input logic [NumBanks-1:0] back_ok,
    input logic eq_wbuf_rd_valid_i,
    input logic [0:0] eq_wbuf_rd_bank_i,
    input logic [WordW-1:0] wbuf_eq_rd_data_o,
    input logic wbuf_eq_rd_invalid_o
);

  logic unreadable;
  logic [WbufRdLat-1:0] unreadable_q;

  assign unreadable = eq_wbuf_rd_valid_i && (state_q[eq_wbuf_rd_bank_i] != BankReady)
      && (state_q[eq_wbuf_rd_bank_i] != BankLive);

  // Follow reads of banks that are neither ready nor live
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      unreadable_q <= '0;
    end else if (soft_reset_i) begin
      unreadable_q <= '0;
    end else begin
      unreadable_q <= {unreadable_q[WbufRdLat-2:0], unreadable};
    end
  end

  // Check writes against the bank state, and reads against the writes of the same bank
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always @(posedge clk) begin
      if (rst_ni && ram_we[b]) bank_write_state : assert (state_q[b] == BankWriting);
      if (rst_ni) begin
        bank_read_write :
        assert ((!eq_ok[b] || (!ram_we[b] && !back_ok[b])) && (!back_ok[b] || !ingest_write[b]));
      end
    end
  end

  // Check the answer of every unreadable read
  always @(posedge clk) begin
    if (rst_ni && unreadable_q[WbufRdLat-1]) begin
      bank_read_state : assert (wbuf_eq_rd_invalid_o && (wbuf_eq_rd_data_o == '0));
    end
  end

endmodule

bind lgm_wbuf lgm_formal_bank u_formal_bank (
    .clk                 (clk),
    .rst_ni              (rst_ni),
    .soft_reset_i        (soft_reset_i),
    .state_q             (state_q),
    .ram_we              (ram_we),
    .ingest_write        (ingest_write),
    .eq_ok               (eq_ok),
    .back_ok             (back_ok),
    .eq_wbuf_rd_valid_i  (eq_wbuf_rd_valid_i),
    .eq_wbuf_rd_bank_i   (eq_wbuf_rd_bank_i),
    .wbuf_eq_rd_data_o   (wbuf_eq_rd_data_o),
    .wbuf_eq_rd_invalid_o(wbuf_eq_rd_invalid_o)
);
