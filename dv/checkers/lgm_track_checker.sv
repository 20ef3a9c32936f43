// Detector protocol checker
module lgm_track_checker
  import lgm_pkg::*;
#(
    parameter int unsigned VERDICT_LATENCY = TrackLatency
) (
    input logic       clk,
    input logic       rst_ni,
    input logic       soft_reset_i,
    input logic       ingest_track_valid_i,
    input track_tap_t ingest_track_tap_i,
    input logic       track_seq_verdict_valid_o,
    input verdict_t   track_seq_verdict_o,
    input events_t    track_events_o
);

  logic detect_job;
  logic detect_eoj;
  logic detect_start;
  logic in_job_q;
  logic verdict_pending_q;

  assign detect_job = ingest_track_tap_i.role != RoleDrop
      && (ingest_track_tap_i.detect || ingest_track_tap_i.role == RoleDetect);
  assign detect_eoj = ingest_track_valid_i && ingest_track_tap_i.eoj && detect_job;
  assign detect_start = ingest_track_valid_i && !in_job_q && detect_job;

  // Follow jobs and the detection job awaiting its verdict
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q          <= 1'b0;
      verdict_pending_q <= 1'b0;
    end else if (soft_reset_i) begin
      in_job_q          <= 1'b0;
      verdict_pending_q <= 1'b0;
    end else begin
      if (ingest_track_valid_i) in_job_q <= !ingest_track_tap_i.eoj;
      if (detect_eoj) verdict_pending_q <= 1'b1;
      else if (track_seq_verdict_valid_o) verdict_pending_q <= 1'b0;
    end
  end

  // One detection job at a time
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
      detect_start |-> !verdict_pending_q || track_seq_verdict_valid_o)
  else $error("lgm_track_checker: detection job started before the previous verdict");

  // Verdict at the stated latency
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
      detect_eoj |-> ##VERDICT_LATENCY track_seq_verdict_valid_o)
  else $error("lgm_track_checker: verdict not %0d cycles after the last beat", VERDICT_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
      track_seq_verdict_valid_o |-> verdict_pending_q)
  else $error("lgm_track_checker: verdict without a detection job");

  // Events only with the verdict
  assert property (@(posedge clk) disable iff (!rst_ni)
      track_events_o.trip == (track_seq_verdict_valid_o && track_seq_verdict_o.trip))
  else $error("lgm_track_checker: trip event differs from the verdict");

  assert property (@(posedge clk) disable iff (!rst_ni)
      track_events_o.sat[UnitTrack] |-> track_seq_verdict_valid_o && !track_seq_verdict_o.trip)
  else $error("lgm_track_checker: saturation reported without a used correction");

  // Tripped verdicts carry a unit correction
  assert property (@(posedge clk) disable iff (!rst_ni)
      track_seq_verdict_valid_o && track_seq_verdict_o.trip
      |-> track_seq_verdict_o.corr.i == 16'sd16384 && track_seq_verdict_o.corr.q == '0)
  else $error("lgm_track_checker: tripped verdict with a correction");

  // Derates stay at or below one, and tripped verdicts carry one
  assert property (@(posedge clk) disable iff (!rst_ni)
      track_seq_verdict_valid_o |-> track_seq_verdict_o.derate <= PacketDerateOne)
  else $error("lgm_track_checker: derate above one");

  assert property (@(posedge clk) disable iff (!rst_ni)
      track_seq_verdict_valid_o && track_seq_verdict_o.trip
      |-> track_seq_verdict_o.derate == PacketDerateOne)
  else $error("lgm_track_checker: tripped verdict with a derate");

endmodule
