// Complex multiplier testbench
module tb_lgm_cmul #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 16,
    parameter int unsigned STAGES = 2,
    parameter bit CONJ_B = 1'b0,
    parameter int unsigned VECTORS = 200000
);

  logic                  clk = 1'b0;
  logic signed [ AW-1:0] a_re_i;
  logic signed [ AW-1:0] a_im_i;
  logic signed [ BW-1:0] b_re_i;
  logic signed [ BW-1:0] b_im_i;
  logic signed [AW+BW:0] p_re_o;
  logic signed [AW+BW:0] p_im_o;

  longint                expect_re  [STAGES];
  longint                expect_im  [STAGES];
  int                    filled;
  int                    errors;
  int                    checked;

  lgm_cmul #(
      .AW    (AW),
      .BW    (BW),
      .STAGES(STAGES),
      .CONJ_B(CONJ_B)
  ) dut (
      .clk   (clk),
      .a_re_i(a_re_i),
      .a_im_i(a_im_i),
      .b_re_i(b_re_i),
      .b_im_i(b_im_i),
      .p_re_o(p_re_o),
      .p_im_o(p_im_o)
  );

  always #1 clk = ~clk;

  // Draw an operand, often at full scale
  function automatic longint draw(input int unsigned width);
    longint value;
    case ($urandom_range(
        0, 7
    ))
      0: value = -(longint'(1) << (width - 1));
      1: value = (longint'(1) << (width - 1)) - 1;
      2: value = 0;
      default: value = longint'($urandom()) ^ (longint'($urandom()) << 32);
    endcase
    value = value <<< (64 - width);
    return value >>> (64 - width);
  endfunction

  initial begin
    longint ar;
    longint ai;
    longint br;
    longint bi;

    $display("tb_lgm_cmul: AW=%0d BW=%0d STAGES=%0d CONJ_B=%0d", AW, BW, STAGES, CONJ_B);
    errors  = 0;
    checked = 0;
    filled  = 0;

    for (int v = 0; v < VECTORS; v++) begin

      // Apply operands
      ar     = draw(AW);
      ai     = draw(AW);
      br     = draw(BW);
      bi     = draw(BW);
      a_re_i = AW'(ar);
      a_im_i = AW'(ai);
      b_re_i = BW'(br);
      b_im_i = BW'(bi);
      @(posedge clk);

      // Shift the reference pipeline
      for (int s = STAGES - 1; s > 0; s--) begin
        expect_re[s] = expect_re[s-1];
        expect_im[s] = expect_im[s-1];
      end
      if (CONJ_B) begin
        expect_re[0] = ar * br + ai * bi;
        expect_im[0] = ai * br - ar * bi;
      end else begin
        expect_re[0] = ar * br - ai * bi;
        expect_im[0] = ai * br + ar * bi;
      end
      filled++;
      #0.5;

      // Compare once the pipeline is full
      if (filled >= STAGES) begin
        checked++;
        if (longint'(p_re_o) != expect_re[STAGES-1] || longint'(p_im_o) != expect_im[STAGES-1]) begin
          errors++;
          if (errors <= 10) begin
            $display("tb_lgm_cmul: mismatch at vector %0d: got (%0d, %0d) expected (%0d, %0d)", v,
                     p_re_o, p_im_o, expect_re[STAGES-1], expect_im[STAGES-1]);
          end
        end
      end
      if (v % 50000 == 0) $display("tb_lgm_cmul: %0d vectors, %0d errors", v, errors);
    end

    $display("tb_lgm_cmul: %0d products checked, %0d errors", checked, errors);
    lgm_unit_pkg::end_test(errors != 0);
  end

endmodule
