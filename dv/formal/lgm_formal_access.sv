// Weight bank ownership proof
module lgm_formal_access
  import lgm_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic [NumBanks-1:0] wgen_write,
    input logic [NumBanks-1:0] ingest_write,
    input logic [NumBanks-1:0] eq_ok,
    input logic [NumBanks-1:0] back_ok,
    input logic pipe_clash
);

  // Check one access per bank
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always @(posedge clk) begin
      if (rst_ni && !soft_reset_i) begin
        bank_one_access :
        assert ((32'(wgen_write[b]) + 32'(ingest_write[b]) + 32'(eq_ok[b])
                                   + 32'(back_ok[b])) <= 32'd1);
      end
    end
  end

  // Check that no compute job runs beside a background build
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i) bank_build_alone : assert (!pipe_clash);
  end

endmodule

bind lgm_formal_top lgm_formal_access u_access (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .soft_reset_i(soft_reset_i),
    .wgen_write  (u_wbuf.wgen_write),
    .ingest_write(u_wbuf.ingest_write),
    .eq_ok       (u_wbuf.eq_ok),
    .back_ok     (u_wbuf.back_ok),
    .pipe_clash  (pipe_clash)
);
