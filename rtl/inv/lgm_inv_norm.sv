// Wide block normalizer
module lgm_inv_norm
  import lgm_inv_pkg::*;
#(
    parameter int unsigned N  = 4,
    parameter int unsigned WI = 48,
    parameter int unsigned FI = 46,
    parameter int unsigned W  = 24
) (
    input  logic                      clk,
    input  logic        [   N*WI-1:0] x_i,
    input  logic signed [ExpIntW-1:0] exp_i,
    output logic        [    N*W-1:0] y_o,
    output logic signed [ExpIntW-1:0] exp_o,
    output logic                      zero_o
);

  localparam int unsigned CountW = $clog2(WI);

  if (WI < W) begin : g_bad_width
    $error("lgm_inv_norm: WI must be at least W");
  end

  logic                      all_zero;
  logic        [ CountW-1:0] sign_count;
  logic        [   N*WI-1:0] x_q1;
  logic        [ CountW-1:0] sign_count_q1;
  logic                      zero_q1;
  logic signed [ExpIntW-1:0] exp_q1;
  logic        [       WI:0] extended      [N];

  // Count redundant sign bits of the set
  lgm_sign_count #(
      .N     (N),
      .W     (WI),
      .CountW(CountW)
  ) u_sign_count (
      .x_i    (x_i),
      .count_o(sign_count),
      .zero_o (all_zero)
  );

  always_ff @(posedge clk) begin
    x_q1          <= x_i;
    sign_count_q1 <= sign_count;
    zero_q1       <= all_zero;
    exp_q1        <= exp_i;
  end

  // Shift left in WI+1 bits and keep the top W, a floor
  always_comb begin
    for (int n = 0; n < N; n++) begin
      extended[n] = {x_q1[WI*n+WI-1], x_q1[WI*n+:WI]} << sign_count_q1;
    end
  end

  always_ff @(posedge clk) begin
    zero_o <= zero_q1;
    if (zero_q1) begin
      y_o   <= '0;
      exp_o <= '0;
    end else begin
      exp_o <= exp_q1 + ExpIntW'(WI) - ExpIntW'(FI) - ExpIntW'(sign_count_q1);
      for (int n = 0; n < N; n++) begin
        y_o[W*n+:W] <= extended[n][WI-:W];
      end
    end
  end

endmodule
