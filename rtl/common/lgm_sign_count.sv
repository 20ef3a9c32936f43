// Redundant sign bits of a set
module lgm_sign_count #(
    parameter int unsigned N = 4,
    parameter int unsigned W = 24,
    parameter int unsigned CountW = $clog2(W)
) (
    input  logic [   N*W-1:0] x_i,
    output logic [CountW-1:0] count_o,
    output logic              zero_o
);

  logic [W-2:0] differ;

  // Merge sign differences
  always_comb begin
    differ = '0;
    zero_o = 1'b1;
    for (int n = 0; n < N; n++) begin
      differ |= x_i[W*n+:W-1] ^ {(W - 1) {x_i[W*n+W-1]}};
      if (x_i[W*n+:W] != '0) zero_o = 1'b0;
    end
  end

  // Count redundant sign bits
  always_comb begin
    count_o = CountW'(W - 1);
    for (int b = 0; b < W - 1; b++) begin
      if (differ[b]) count_o = CountW'(W - 2 - b);
    end
  end

endmodule
