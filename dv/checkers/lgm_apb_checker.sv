// APB4 protocol checker
module lgm_apb_checker #(
    parameter int unsigned AW = 12,
    parameter int unsigned MAX_WAITS = 16
) (
    input logic          clk,
    input logic          rst_ni,
    input logic          psel,
    input logic          penable,
    input logic          pwrite,
    input logic [AW-1:0] paddr,
    input logic [  31:0] pwdata,
    input logic [   3:0] pstrb,
    input logic [  31:0] prdata,
    input logic          pready,
    input logic          pslverr
);

  logic [$clog2(MAX_WAITS+2)-1:0] waits_q;

  // Count wait states of the access phase
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) waits_q <= '0;
    else if (psel && penable && !pready) waits_q <= waits_q + 1'b1;
    else waits_q <= '0;
  end

  // Enable only inside a selected transfer
  assert property (@(posedge clk) disable iff (!rst_ni) penable |-> psel)
  else $error("lgm_apb_checker: PENABLE without PSEL");

  // Setup phase lasts one cycle
  assert property (@(posedge clk) disable iff (!rst_ni) psel && !penable |=> psel && penable)
  else $error("lgm_apb_checker: setup phase not followed by the access phase");

  // Request held through wait states
  assert property (@(posedge clk) disable iff (!rst_ni) psel && penable && !pready |=> psel && penable
                   && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("lgm_apb_checker: request changed during wait states");

  // Access phase ends with the transfer
  assert property (@(posedge clk) disable iff (!rst_ni) psel && penable && pready |=> !penable)
  else $error("lgm_apb_checker: PENABLE held after the transfer");

  // Known response in the access phase
  assert property (@(posedge clk) disable iff (!rst_ni) psel && penable |-> !$isunknown(pready))
  else $error("lgm_apb_checker: PREADY unknown in the access phase");

  assert property (@(posedge clk) disable iff (!rst_ni) psel && penable && pready |-> !$isunknown(
      pslverr
  ))
  else $error("lgm_apb_checker: PSLVERR unknown at the transfer");

  assert property (@(posedge clk) disable iff (!rst_ni) psel && penable && pready && !pwrite && !pslverr
                   |-> !$isunknown(
      prdata
  ))
  else $error("lgm_apb_checker: PRDATA unknown at a read transfer");

  // Bounded wait states
  assert property (@(posedge clk) disable iff (!rst_ni) waits_q <= MAX_WAITS[$bits(waits_q)-1:0])
  else $error("lgm_apb_checker: more than %0d wait states", MAX_WAITS);

endmodule
