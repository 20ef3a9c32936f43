// Block-floating normalizer testbench
module tb_lgm_normalize #(
    parameter int unsigned N = 4,
    parameter int unsigned W = 24,
    parameter int unsigned SW = 6,
    parameter int unsigned VECTORS = 100000
);

  localparam int unsigned Latency = 2;

  logic                  clk = 1'b0;
  logic        [N*W-1:0] x_i;
  logic        [N*W-1:0] y_o;
  logic signed [ SW-1:0] shift_o;
  logic                  zero_o;

  logic        [N*W-1:0] history    [Latency];
  int                    filled;
  int                    errors;
  int                    checked;
  int                    shift_seen [int];

  lgm_normalize #(
      .N (N),
      .W (W),
      .SW(SW)
  ) dut (
      .clk    (clk),
      .x_i    (x_i),
      .y_o    (y_o),
      .shift_o(shift_o),
      .zero_o (zero_o)
  );

  always #1 clk = ~clk;

  // Draw an entry of random magnitude
  function automatic longint draw(input int unsigned bits);
    longint value;
    case ($urandom_range(
        0, 9
    ))
      0: value = 0;
      1: value = -1;
      2: value = -(longint'(1) << (bits - 1));
      3: value = (longint'(1) << (bits - 1)) - 1;
      default: value = longint'($urandom()) ^ (longint'($urandom()) << 32);
    endcase
    value = value <<< (64 - bits);
    return value >>> (64 - bits);
  endfunction

  // Check the result against the rule and the input
  task automatic check(input logic [N*W-1:0] x, input int v);
    longint entry_x;
    longint entry_y;
    longint shifted;
    logic   all_zero;
    logic   any_tight;
    logic   bad;

    all_zero  = (x == '0);
    any_tight = 1'b0;
    bad       = 1'b0;
    if (zero_o != all_zero) bad = 1'b1;
    if (all_zero && (y_o != '0 || shift_o != '0)) bad = 1'b1;
    if (!all_zero) begin
      if (shift_o < -1 || shift_o > $signed(W - 2)) bad = 1'b1;
      for (int n = 0; n < N; n++) begin
        entry_x = longint'($signed(x[W*n+:W]));
        entry_y = longint'($signed(y_o[W*n+:W]));
        shifted = (shift_o < 0) ? (entry_x >>> 1) : (entry_x <<< shift_o);
        if (entry_y != shifted) bad = 1'b1;
        if (y_o[W*n+W-1] != y_o[W*n+W-2]) bad = 1'b1;
        if (y_o[W*n+W-3] != y_o[W*n+W-1]) any_tight = 1'b1;
      end
      if (!any_tight) bad = 1'b1;
      shift_seen[int'(shift_o)] = 1;
    end
    checked++;
    if (bad) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_lgm_normalize: mismatch at vector %0d: x=%h y=%h shift=%0d zero=%0d", v, x,
                 y_o, shift_o, zero_o);
      end
    end
  endtask

  initial begin
    int bits;

    $display("tb_lgm_normalize: N=%0d W=%0d SW=%0d", N, W, SW);
    errors  = 0;
    checked = 0;
    filled  = 0;

    for (int v = 0; v < VECTORS; v++) begin

      // Apply a set whose largest entry has a random width
      bits = $urandom_range(1, W);
      for (int n = 0; n < N; n++) begin
        x_i[W*n+:W] = W'(draw($urandom_range(0, 3) == 0 ? W : bits));
      end
      if ($urandom_range(0, 49) == 0) x_i = '0;
      @(posedge clk);

      // Follow the two-stage latency
      history[1] = history[0];
      history[0] = x_i;
      filled++;
      #0.5;
      if (filled >= Latency) check(history[1], v);
      if (v % 25000 == 0) $display("tb_lgm_normalize: %0d vectors, %0d errors", v, errors);
    end

    $display("tb_lgm_normalize: %0d sets checked, %0d errors, %0d distinct shifts", checked,
             errors, shift_seen.num());
    lgm_unit_pkg::end_test(errors != 0 || shift_seen.num() != W);
  end

endmodule
