// Adder tree testbench
module tb_lgm_add_tree #(
    parameter int unsigned N = 8,
    parameter int unsigned IW = 32,
    parameter int unsigned VECTORS = 100000
);

  localparam int unsigned Levels = $clog2(N);
  localparam int unsigned OW = IW + Levels;
  localparam int unsigned Depth = Levels + 1;

  logic                   clk = 1'b0;
  logic        [N*IW-1:0] in_i;
  logic signed [  OW-1:0] sum_o;

  longint                 expect_sum [Depth];
  int                     filled;
  int                     errors;
  int                     checked;

  lgm_add_tree #(
      .N (N),
      .IW(IW)
  ) dut (
      .clk  (clk),
      .in_i (in_i),
      .sum_o(sum_o)
  );

  always #1 clk = ~clk;

  // Draw an entry, often at full scale
  function automatic longint draw();
    longint value;
    case ($urandom_range(
        0, 5
    ))
      0: value = -(longint'(1) << (IW - 1));
      1: value = (longint'(1) << (IW - 1)) - 1;
      default: value = longint'($urandom()) ^ (longint'($urandom()) << 32);
    endcase
    value = value <<< (64 - IW);
    return value >>> (64 - IW);
  endfunction

  initial begin
    longint total;
    longint entry;
    logic   all_extreme;

    $display("tb_lgm_add_tree: N=%0d IW=%0d latency %0d", N, IW, Levels);
    errors  = 0;
    checked = 0;
    filled  = 0;

    for (int v = 0; v < VECTORS; v++) begin

      // Apply a vector, sometimes every entry at one extreme
      total       = 0;
      all_extreme = ($urandom_range(0, 19) == 0);
      for (int n = 0; n < N; n++) begin
        entry = all_extreme ? -(longint'(1) << (IW - 1)) : draw();
        in_i[IW*n+:IW] = IW'(entry);
        total += entry;
      end

      // Model the latency, none for a single entry
      if (Levels == 0) begin
        #0.5;
        checked++;
        if (longint'(sum_o) != total) errors++;
        @(posedge clk);
      end else begin
        @(posedge clk);
        for (int s = Depth - 1; s > 0; s--) expect_sum[s] = expect_sum[s-1];
        expect_sum[0] = total;
        filled++;
        #0.5;
        if (filled >= Levels) begin
          checked++;
          if (longint'(sum_o) != expect_sum[Levels-1]) begin
            errors++;
            if (errors <= 10) begin
              $display("tb_lgm_add_tree: mismatch at vector %0d: got %0d expected %0d", v, sum_o,
                       expect_sum[Levels-1]);
            end
          end
        end
      end
      if (v % 25000 == 0) $display("tb_lgm_add_tree: %0d vectors, %0d errors", v, errors);
    end

    $display("tb_lgm_add_tree: %0d sums checked, %0d errors", checked, errors);
    lgm_unit_pkg::end_test(errors != 0);
  end

endmodule
