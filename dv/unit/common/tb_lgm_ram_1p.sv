// Single-port RAM testbench
module tb_lgm_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned OPS   = 40000
);

  localparam int unsigned AddrW = $clog2(DEPTH);

  logic             clk = 1'b0;
  logic             rst_ni;
  logic             en_i;
  logic             we_i;
  logic [AddrW-1:0] addr_i;
  logic [WIDTH-1:0] wdata_i;
  logic [WIDTH-1:0] rdata_o;

  logic [WIDTH-1:0] shadow       [DEPTH];
  logic             written      [DEPTH];
  logic [WIDTH-1:0] expect_data;
  logic             expect_known;
  int               errors;
  int               reads;

  lgm_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

  always #1 clk = ~clk;

  initial begin
    $display("tb_lgm_ram_1p: DEPTH=%0d WIDTH=%0d", DEPTH, WIDTH);
    errors       = 0;
    reads        = 0;
    expect_known = 1'b0;
    for (int a = 0; a < DEPTH; a++) written[a] = 1'b0;

    // Pulse the reset before the first edge
    rst_ni = 1'b0;
    #0.5;
    rst_ni = 1'b1;

    for (int op = 0; op < OPS; op++) begin

      // Apply a write, a read or an idle cycle
      en_i    = ($urandom_range(0, 5) != 0);
      we_i    = ($urandom_range(0, 1) != 0);
      addr_i  = AddrW'($urandom_range(0, DEPTH - 1));
      wdata_i = lgm_unit_pkg::random_bits#(WIDTH)::draw();
      if (op < DEPTH) begin
        en_i   = 1'b1;
        we_i   = 1'b1;
        addr_i = AddrW'(op);
      end
      @(posedge clk);

      // Update the shadow copy
      if (en_i && we_i) begin
        shadow[addr_i]  = wdata_i;
        written[addr_i] = 1'b1;
      end else if (en_i) begin
        expect_data  = shadow[addr_i];
        expect_known = written[addr_i];
      end
      #0.5;

      // Read data holds until the next read
      if (expect_known) begin
        reads++;
        if (rdata_o !== expect_data) begin
          errors++;
          if (errors <= 10) $display("tb_lgm_ram_1p: mismatch at op %0d", op);
        end
      end
      if (op % 10000 == 0) $display("tb_lgm_ram_1p: %0d operations, %0d errors", op, errors);
    end

    $display("tb_lgm_ram_1p: %0d read checks, %0d errors", reads, errors);
    lgm_unit_pkg::end_test(errors != 0);
  end

endmodule
