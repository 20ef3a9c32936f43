// Pipelined adder tree
module lgm_add_tree #(
    parameter int unsigned N  = 8,
    parameter int unsigned IW = 32,
    parameter int unsigned OW = IW + $clog2(N)
) (
    input  logic                   clk,
    input  logic        [N*IW-1:0] in_i,
    output logic signed [  OW-1:0] sum_o
);

  localparam int unsigned Levels = $clog2(N);

  // Entries per level
  function automatic int unsigned level_count(input int level);
    int unsigned count;
    count = N;
    for (int k = 0; k < level; k++) count = (count + 1) / 2;
    return count;
  endfunction

  // Check configuration
  if (N < 1) begin : g_bad_n
    $error("lgm_add_tree: N must be at least 1");
  end
  if (OW < IW + Levels) begin : g_bad_ow
    $error("lgm_add_tree: OW is below full precision");
  end

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Count = level_count(l);
    localparam int unsigned PrevCount = level_count(l - 1);

    logic [Count-1:0][IW+l-1:0] sum_q;

    if (l == 0) begin : g_input

      // Unpack the inputs
      for (genvar n = 0; n < N; n++) begin : g_entry
        assign sum_q[n] = in_i[IW*n+:IW];
      end

    end else begin : g_add

      // Add pairs
      for (genvar j = 0; j < Count; j++) begin : g_node
        if (2 * j + 1 < PrevCount) begin : g_pair
          always_ff @(posedge clk) begin
            sum_q[j] <= (IW + l)'($signed(g_level[l-1].sum_q[2*j])) +
                (IW + l)'($signed(g_level[l-1].sum_q[2*j+1]));
          end
        end else begin : g_pass
          always_ff @(posedge clk) begin
            sum_q[j] <= (IW + l)'($signed(g_level[l-1].sum_q[2*j]));
          end
        end
      end

    end
  end

  // Sink the unused clock
  if (Levels == 0) begin : g_wire
    logic unused_clock;
    assign unused_clock = clk;
  end

  assign sum_o = OW'($signed(g_level[Levels].sum_q[0]));

endmodule
