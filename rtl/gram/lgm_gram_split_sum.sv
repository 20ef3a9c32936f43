// Chain sum in low and high parts
module lgm_gram_split_sum #(
    parameter int unsigned N       = 8,
    parameter int unsigned IW      = 33,
    parameter int unsigned SPLIT_W = 16,
    parameter int unsigned LEVELS  = $clog2(N)
) (
    input  logic                                clk,
    input  logic        [             N*IW-1:0] in_i,
    output logic signed [     SPLIT_W+LEVELS:0] low_o,
    output logic signed [IW-SPLIT_W+LEVELS-1:0] high_o
);

  localparam int unsigned LowW = SPLIT_W + 1;
  localparam int unsigned HighW = IW - SPLIT_W;
  localparam int unsigned TreeLevels = $clog2(N);
  localparam int unsigned PadStages = LEVELS - TreeLevels;

  logic        [          N*LowW-1:0] low_in;
  logic        [         N*HighW-1:0] high_in;
  logic signed [ LowW+TreeLevels-1:0] low_sum;
  logic signed [HighW+TreeLevels-1:0] high_sum;

  // Check configuration
  if (SPLIT_W < 1 || SPLIT_W >= IW) begin : g_bad_split
    $error("lgm_gram_split_sum: SPLIT_W must lie in 1..IW-1");
  end
  if (LEVELS < TreeLevels) begin : g_bad_levels
    $error("lgm_gram_split_sum: LEVELS is below the tree depth of N");
  end

  // Split each term
  for (genvar n = 0; n < N; n++) begin : g_term
    assign low_in[LowW*n+:LowW]    = {1'b0, in_i[IW*n+:SPLIT_W]};
    assign high_in[HighW*n+:HighW] = in_i[IW*n+SPLIT_W+:HighW];
  end

  // Add the parts in two trees, so that no add is wider than its part.
  lgm_add_tree #(
      .N (N),
      .IW(LowW),
      .OW(LowW + TreeLevels)
  ) u_low (
      .clk  (clk),
      .in_i (low_in),
      .sum_o(low_sum)
  );

  lgm_add_tree #(
      .N (N),
      .IW(HighW),
      .OW(HighW + TreeLevels)
  ) u_high (
      .clk  (clk),
      .in_i (high_in),
      .sum_o(high_sum)
  );

  // Pad a shallow tree to LEVELS stages, so that every sum leaves on the same cycle.
  if (PadStages == 0) begin : g_no_pad
    assign low_o  = low_sum;
    assign high_o = high_sum;
  end else begin : g_pad
    logic [PadStages-1:0][SPLIT_W+LEVELS:0] low_q;
    logic [PadStages-1:0][IW-SPLIT_W+LEVELS-1:0] high_q;

    always_ff @(posedge clk) begin
      low_q[0]  <= (SPLIT_W + LEVELS + 1)'(low_sum);
      high_q[0] <= (IW - SPLIT_W + LEVELS)'(high_sum);
      for (int s = 1; s < PadStages; s++) begin
        low_q[s]  <= low_q[s-1];
        high_q[s] <= high_q[s-1];
      end
    end

    assign low_o  = low_q[PadStages-1];
    assign high_o = high_q[PadStages-1];
  end

endmodule
