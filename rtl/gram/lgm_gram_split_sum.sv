// Chain sum in low and high parts
module lgm_gram_split_sum #(
    parameter int unsigned N       = 8,
    parameter int unsigned IW      = 33,
    parameter int unsigned SPLIT_W = 16
) (
    input  logic                                   clk,
    input  logic        [                N*IW-1:0] in_i,
    output logic signed [     SPLIT_W+$clog2(N):0] low_o,
    output logic signed [IW-SPLIT_W+$clog2(N)-1:0] high_o
);

  localparam int unsigned LowW = SPLIT_W + 1;
  localparam int unsigned HighW = IW - SPLIT_W;

  logic [ N*LowW-1:0] low_in;
  logic [N*HighW-1:0] high_in;

  // Check configuration
  if (SPLIT_W < 1 || SPLIT_W >= IW) begin : g_bad_split
    $error("lgm_gram_split_sum: SPLIT_W must lie in 1..IW-1");
  end

  // Split every term into an unsigned low part and a signed high part
  for (genvar n = 0; n < N; n++) begin : g_term
    assign low_in[LowW*n+:LowW]    = {1'b0, in_i[IW*n+:SPLIT_W]};
    assign high_in[HighW*n+:HighW] = in_i[IW*n+SPLIT_W+:HighW];
  end

  // Add the parts in two trees, so no add is wider than its part
  lgm_add_tree #(
      .N (N),
      .IW(LowW),
      .OW(LowW + $clog2(N))
  ) u_low (
      .clk  (clk),
      .en_i (1'b1),
      .in_i (low_in),
      .sum_o(low_o)
  );

  lgm_add_tree #(
      .N (N),
      .IW(HighW),
      .OW(HighW + $clog2(N))
  ) u_high (
      .clk  (clk),
      .en_i (1'b1),
      .in_i (high_in),
      .sum_o(high_o)
  );

endmodule
