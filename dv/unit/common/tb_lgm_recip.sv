// Reciprocal testbench
module tb_lgm_recip #(
    parameter int unsigned IW = 16,
    parameter int unsigned OW = 16,
    parameter int unsigned SEEDW = 10
);

  localparam int unsigned Latency = 4;
  localparam longint Count = longint'(1) << (IW - 1);

  logic            clk = 1'b0;
  logic   [IW-1:0] x_i;
  logic   [OW-1:0] r_o;

  longint          expect_r    [Latency];
  longint          history_x   [Latency];
  int              filled;
  longint          errors;
  longint          checked;
  real             worst_error;
  longint          worst_x;
  real             worst_lsb;

  lgm_recip #(
      .IW   (IW),
      .OW   (OW),
      .SEEDW(SEEDW)
  ) dut (
      .clk (clk),
      .x_i (x_i),
      .r_o (r_o)
  );

  always #1 clk = ~clk;

  // Integer definition of the reciprocal
  function automatic longint reference(input longint x);
    longint index;
    longint denominator;
    longint seed;
    longint prod;
    longint corr;
    longint result;
    int     seed_frac;
    int     corr_frac;
    int     prod_frac;
    int     out_shift;
    seed_frac = SEEDW + 2;
    corr_frac = OW + 2;
    prod_frac = IW + seed_frac;
    out_shift = seed_frac + corr_frac - (OW - 1);
    index = (x >> (IW - 1 - SEEDW)) & ((longint'(1) << SEEDW) - 1);
    denominator = (longint'(1) << (SEEDW + 1)) + 2 * index + 1;
    seed = ((longint'(1) << (seed_frac + SEEDW + 3)) + denominator) / (2 * denominator);
    prod = x * seed;
    corr        = ((longint'(1) << (prod_frac + 1)) - prod + (longint'(1) << (prod_frac - corr_frac - 1)))
                  >> (prod_frac - corr_frac);
    result = (seed * corr + (longint'(1) << (out_shift - 1))) >> out_shift;
    if (result > (longint'(1) << OW) - 1) result = (longint'(1) << OW) - 1;
    return result;
  endfunction

  // Stream every x in [1/2, 1), then drain
  initial begin
    longint x;
    longint step;
    real    value;
    real    error;
    real    bound;

    $display("tb_lgm_recip: IW=%0d OW=%0d SEEDW=%0d", IW, OW, SEEDW);
    errors      = 0;
    checked     = 0;
    filled      = 0;
    worst_error = 0.0;
    worst_lsb   = 0.0;
    worst_x     = 0;
    step        = (IW > 20) ? 61 : 1;
    x           = Count;

    while (x < 2 * Count + Latency * step) begin
      x_i  = IW'((x < 2 * Count) ? x : Count);
      @(posedge clk);
      for (int s = Latency - 1; s > 0; s--) begin
        expect_r[s]  = expect_r[s-1];
        history_x[s] = history_x[s-1];
      end
      expect_r[0]  = reference(longint'(x_i));
      history_x[0] = longint'(x_i);
      filled++;
      x += step;
      #0.5;

      // Compare bits and measure the error against 1/x
      if (filled >= Latency) begin
        checked++;
        if (longint'(r_o) != expect_r[Latency-1]) begin
          errors++;
          if (errors <= 10) begin
            $display("tb_lgm_recip: mismatch for x=%h: got %h expected %h", history_x[Latency-1],
                     r_o, expect_r[Latency-1]);
          end
        end
        value = real'(r_o) / real'(longint'(1) << (OW - 1));
        error = value * real'(history_x[Latency-1]) / real'(longint'(1) << IW) - 1.0;
        if (error < 0.0) error = -error;
        if (error > worst_error) begin
          worst_error = error;
          worst_x     = history_x[Latency-1];
        end
        error = (value - real'(longint'(1) << IW) / real'(history_x[Latency-1]))
                * real'(longint'(1) << (OW - 1));
        if (error < 0.0) error = -error;
        if (error > worst_lsb) worst_lsb = error;
      end
      if (x % 8192 == 0) $display("tb_lgm_recip: x=%h, %0d errors", x_i, errors);
    end

    // Newton term 2^(-2 SEEDW) plus one output LSB for rounding and the clamp at x = 1/2
    bound = 1.0 / real'(longint'(1) << (2 * SEEDW)) + 1.0 / real'(longint'(1) << (OW - 1));
    $display("tb_lgm_recip: %0d inputs checked, %0d errors", checked, errors);
    $display("tb_lgm_recip: relative error bound %e", bound);
    $display("tb_lgm_recip: max relative error %e (%.2f bits) at x=%h, max error %.3f LSB",
             worst_error, -$ln(worst_error) / $ln(2.0), worst_x, worst_lsb);
    lgm_unit_pkg::end_test(errors != 0 || worst_error > bound);
  end

endmodule
