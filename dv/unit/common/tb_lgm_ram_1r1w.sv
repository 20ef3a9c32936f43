// Two-port RAM testbench
module tb_lgm_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned OPS   = 40000
);

  localparam int unsigned AddrW = $clog2(DEPTH);

  logic             clk = 1'b0;
  logic             we_i;
  logic [AddrW-1:0] waddr_i;
  logic [WIDTH-1:0] wdata_i;
  logic             re_i;
  logic [AddrW-1:0] raddr_i;
  logic [WIDTH-1:0] rdata_o;

  logic [WIDTH-1:0] shadow       [DEPTH];
  logic             written      [DEPTH];
  logic [WIDTH-1:0] expect_data;
  logic             expect_known;
  int               errors;
  int               reads;
  int               collisions;

  lgm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

  always #1 clk = ~clk;

  initial begin
    $display("tb_lgm_ram_1r1w: DEPTH=%0d WIDTH=%0d", DEPTH, WIDTH);
    errors       = 0;
    reads        = 0;
    collisions   = 0;
    expect_known = 1'b0;
    for (int a = 0; a < DEPTH; a++) written[a] = 1'b0;

    for (int op = 0; op < OPS; op++) begin

      // Apply a write and a read, sometimes to one address
      we_i    = ($urandom_range(0, 2) != 0);
      re_i    = ($urandom_range(0, 2) != 0);
      waddr_i = AddrW'($urandom_range(0, DEPTH - 1));
      raddr_i = ($urandom_range(0, 7) == 0) ? waddr_i : AddrW'($urandom_range(0, DEPTH - 1));
      wdata_i = lgm_unit_pkg::random_bits#(WIDTH)::draw();
      if (op < DEPTH) begin
        we_i    = 1'b1;
        waddr_i = AddrW'(op);
      end
      @(posedge clk);

      // Read sees the contents before this cycle's write
      if (re_i) begin
        expect_data  = shadow[raddr_i];
        expect_known = written[raddr_i];
        if (we_i && waddr_i == raddr_i && written[raddr_i]) collisions++;
      end
      if (we_i) begin
        shadow[waddr_i]  = wdata_i;
        written[waddr_i] = 1'b1;
      end
      #0.5;

      if (expect_known) begin
        reads++;
        if (rdata_o !== expect_data) begin
          errors++;
          if (errors <= 10) $display("tb_lgm_ram_1r1w: mismatch at op %0d", op);
        end
      end
      if (op % 10000 == 0) $display("tb_lgm_ram_1r1w: %0d operations, %0d errors", op, errors);
    end

    $display("tb_lgm_ram_1r1w: %0d read checks, %0d same-address collisions, %0d errors", reads,
             collisions, errors);
    lgm_unit_pkg::end_test(errors != 0 || collisions == 0);
  end

endmodule
