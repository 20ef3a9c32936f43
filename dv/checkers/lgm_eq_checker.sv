// Equalizer checker
module lgm_eq_checker
  import lgm_pkg::*;
  import lgm_back_pkg::*;
(
    input logic    clk,
    input logic    rst_ni,
    input logic    soft_reset_i,
    input logic    seq_eq_valid_i,
    input logic    eq_wbuf_rd_valid_o,
    input logic    eq_demap_valid_o,
    input events_t eq_events_o
);

  // Fixed latency while no soft reset intervenes
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
                   seq_eq_valid_i |-> ##EqLatency eq_demap_valid_o)
  else $error("lgm_eq_checker: tone did not leave after %0d cycles", EqLatency);

  // One weight read per admitted tone
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
                   seq_eq_valid_i |-> ##EqReadStage eq_wbuf_rd_valid_o)
  else $error("lgm_eq_checker: weight read missing");

  // Only the unit's own event
  assert property (@(posedge clk) disable iff (!rst_ni)
                   (eq_events_o & ~(events_t'(1) << UnitEq)) == '0)
  else $error("lgm_eq_checker: foreign event driven");

endmodule

bind lgm_eq lgm_eq_checker u_lgm_eq_checker (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .soft_reset_i      (soft_reset_i),
    .seq_eq_valid_i    (seq_eq_valid_i),
    .eq_wbuf_rd_valid_o(eq_wbuf_rd_valid_o),
    .eq_demap_valid_o  (eq_demap_valid_o),
    .eq_events_o       (eq_events_o)
);

