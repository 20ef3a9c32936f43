// AXI4-Stream handshake checker
module lgm_axis_checker #(
    parameter int unsigned DW = 32,
    parameter int unsigned UW = 1
) (
    input logic          clk,
    input logic          rst_ni,
    input logic          tvalid,
    input logic          tready,
    input logic [DW-1:0] tdata,
    input logic [UW-1:0] tuser,
    input logic          tlast
);

  // Known valid out of reset
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(tvalid))
  else $error("lgm_axis_checker: TVALID is unknown");

  // Valid held until ready
  assert property (@(posedge clk) disable iff (!rst_ni) tvalid && !tready |=> tvalid)
  else $error("lgm_axis_checker: TVALID dropped before TREADY");

  // Payload stable while stalled
  assert property (@(posedge clk) disable iff (!rst_ni) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("lgm_axis_checker: payload changed while stalled");

endmodule
