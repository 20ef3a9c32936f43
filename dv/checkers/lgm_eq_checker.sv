// Equalizer checker
module lgm_eq_checker
  import lgm_pkg::*;
  import lgm_back_pkg::*;
(
    input logic    clk,
    input logic    rst_ni,
    input logic    soft_reset_i,
    input logic    seq_eq_valid_i,
    input eq_job_t seq_eq_job_i,
    input logic    eq_wbuf_rd_valid_o,
    input logic    eq_demap_valid_o,
    input events_t eq_events_o
);

  // Fixed latency while no soft reset intervenes
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
                   seq_eq_valid_i |-> ##EqLatency eq_demap_valid_o)
  else $error("lgm_eq_checker: tone did not leave after %0d cycles", EqLatency);

  // One weight read per admitted tone, none for a tone erased before equalization
  logic read_skip;

  assign read_skip = seq_eq_job_i.reason inside {
      4'(ReasonDescError), 4'(ReasonDataIndex), 4'(ReasonEstMissing)
  };

  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
                   seq_eq_valid_i && !read_skip |-> ##EqReadStage eq_wbuf_rd_valid_o)
  else $error("lgm_eq_checker: weight read missing");

  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
                   seq_eq_valid_i && read_skip |-> ##EqReadStage !eq_wbuf_rd_valid_o)
  else $error("lgm_eq_checker: weight read of an erased tone");

  // Derate at or below one
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
                   seq_eq_valid_i |-> seq_eq_job_i.derate <= PacketDerateOne)
  else $error("lgm_eq_checker: derate above one");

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
    .seq_eq_job_i      (seq_eq_job_i),
    .eq_wbuf_rd_valid_o(eq_wbuf_rd_valid_o),
    .eq_demap_valid_o  (eq_demap_valid_o),
    .eq_events_o       (eq_events_o)
);

