// Block-floating normalizer
module lgm_normalize #(
    parameter int unsigned N  = 4,
    parameter int unsigned W  = 24,
    parameter int unsigned SW = 6
) (
    input  logic                  clk,
    input  logic        [N*W-1:0] x_i,
    output logic        [N*W-1:0] y_o,
    output logic signed [ SW-1:0] shift_o,
    output logic                  zero_o
);

  localparam int unsigned CountW = $clog2(W);

  // Check configuration
  if (W < 4) begin : g_bad_w
    $error("lgm_normalize: W must be at least 4");
  end
  if (W - 2 > (1 << (SW - 1)) - 1) begin : g_bad_sw
    $error("lgm_normalize: SW cannot hold a shift of W-2");
  end

  logic              all_zero;
  logic [CountW-1:0] sign_count;
  logic [   N*W-1:0] x_q1;
  logic [CountW-1:0] sign_count_q1;
  logic              zero_q1;

  // Count redundant sign bits
  lgm_sign_count #(
      .N     (N),
      .W     (W),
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
  end

  // Shift into place
  // A set with no spare sign bit is shifted right by one.
  always_ff @(posedge clk) begin
    zero_o <= zero_q1;
    if (zero_q1) begin
      y_o     <= '0;
      shift_o <= '0;
    end else if (sign_count_q1 == '0) begin
      shift_o <= -SW'(1);
      for (int n = 0; n < N; n++) begin
        y_o[W*n+:W] <= W'($signed(x_q1[W*n+:W]) >>> 1);
      end
    end else begin
      shift_o <= SW'(sign_count_q1) - SW'(1);
      for (int n = 0; n < N; n++) begin
        y_o[W*n+:W] <= x_q1[W*n+:W] << (sign_count_q1 - CountW'(1));
      end
    end
  end

endmodule
