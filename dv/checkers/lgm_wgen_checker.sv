// Weight generator join checker
module lgm_wgen_checker (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic inv_wgen_valid_i,
    input logic join_ok,
    input logic orphan
);

  // Every R meets its own Q
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i) inv_wgen_valid_i |-> join_ok)
  else $error("lgm_wgen_checker: R met a Q slot of another tone or no Q slot");

  // No Q slot is left without R
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i) !orphan)
  else $error("lgm_wgen_checker: Q slot reached the join without R");

endmodule
