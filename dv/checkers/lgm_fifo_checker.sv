// FIFO usage checker
module lgm_fifo_checker #(
    parameter int unsigned DEPTH = 8
) (
    input logic                       clk,
    input logic                       rst_ni,
    input logic                       push_i,
    input logic                       full_o,
    input logic                       pop_i,
    input logic                       empty_o,
    input logic [$clog2(DEPTH+1)-1:0] count_o
);

  // Legal pushes and pops
  assert property (@(posedge clk) disable iff (!rst_ni) !(push_i && full_o))
  else $error("lgm_fifo_checker: push while full");

  assert property (@(posedge clk) disable iff (!rst_ni) !(pop_i && empty_o))
  else $error("lgm_fifo_checker: pop while empty");

  // Occupancy in range
  assert property (@(posedge clk) disable iff (!rst_ni) count_o <= ($clog2(DEPTH + 1))'(DEPTH))
  else $error("lgm_fifo_checker: count above depth");

  // Flags agree with the count
  assert property (@(posedge clk) disable iff (!rst_ni) full_o == (count_o == ($clog2(
      DEPTH + 1
  ))'(DEPTH)))
  else $error("lgm_fifo_checker: full flag disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_ni) empty_o == (count_o == '0))
  else $error("lgm_fifo_checker: empty flag disagrees with count");

endmodule
