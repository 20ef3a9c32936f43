// FIFO testbench
module tb_lgm_fifo #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 32,
    parameter bit ILLEGAL = 1'b0,
    parameter int unsigned OPS = 60000
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic              clk = 1'b0;
  logic              rst_ni;
  logic              clear_i;
  logic              push_i;
  logic [ WIDTH-1:0] wdata_i;
  logic              full_o;
  logic              pop_i;
  logic [ WIDTH-1:0] rdata_o;
  logic              empty_o;
  logic [CountW-1:0] count_o;

  logic [ WIDTH-1:0] queue      [$];
  int                errors;
  int                pushes;
  int                pops;
  int                full_seen;
  int                ignored;

  lgm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .full_o (full_o),
      .pop_i  (pop_i),
      .rdata_o(rdata_o),
      .empty_o(empty_o),
      .count_o(count_o)
  );

  // Checker only while the traffic is legal
  if (!ILLEGAL) begin : g_checker
    lgm_fifo_checker #(
        .DEPTH(DEPTH)
    ) u_checker (
        .clk    (clk),
        .rst_ni (rst_ni),
        .push_i (push_i),
        .full_o (full_o),
        .pop_i  (pop_i),
        .empty_o(empty_o),
        .count_o(count_o)
    );
  end

  always #1 clk = ~clk;

  // Compare the outputs with the reference queue
  task automatic check(input int op);
    logic bad;
    bad = 1'b0;
    if (int'(count_o) != queue.size()) bad = 1'b1;
    if (empty_o != (queue.size() == 0)) bad = 1'b1;
    if (full_o != (queue.size() == DEPTH)) bad = 1'b1;
    if (queue.size() != 0 && rdata_o !== queue[0]) bad = 1'b1;
    if (bad) begin
      errors++;
      if (errors <= 10) begin
        $display(
            "tb_lgm_fifo: mismatch at op %0d: count %0d expected %0d, empty %0d full %0d, head %h expected %h",
            op, count_o, queue.size(), empty_o, full_o, rdata_o, queue.size() ? queue[0] : 0);
      end
    end
  endtask

  initial begin
    int push_weight;
    int pop_weight;
    bit do_push;
    bit do_pop;

    $display("tb_lgm_fifo: DEPTH=%0d WIDTH=%0d ILLEGAL=%0d", DEPTH, WIDTH, ILLEGAL);
    errors    = 0;
    pushes    = 0;
    pops      = 0;
    full_seen = 0;
    ignored   = 0;

    // Reset
    rst_ni    = 1'b0;
    clear_i   = 1'b0;
    push_i    = 1'b0;
    pop_i     = 1'b0;
    wdata_i   = '0;
    repeat (3) @(posedge clk);
    #0.5 rst_ni = 1'b1;

    for (int op = 0; op < OPS; op++) begin

      // Change the fill bias every thousand operations
      if (op % 1000 == 0) begin
        push_weight = $urandom_range(1, 9);
        pop_weight  = 10 - push_weight;
      end

      // Apply a push, a pop, or a clear now and then
      #0.5;
      push_i  = ($urandom_range(1, 10) <= push_weight);
      pop_i   = ($urandom_range(1, 10) <= pop_weight);
      clear_i = ($urandom_range(0, 4999) == 0);
      wdata_i = lgm_unit_pkg::random_bits#(WIDTH)::draw();
      if (!ILLEGAL) begin
        push_i &= !full_o;
        pop_i &= !empty_o;
      end
      if ((push_i && full_o) || (pop_i && empty_o)) ignored++;

      // Update the reference queue from the state before the edge
      do_push = push_i && (queue.size() < DEPTH);
      do_pop  = pop_i && (queue.size() != 0);
      if (clear_i) begin
        queue.delete();
      end else begin
        if (do_pop) begin
          void'(queue.pop_front());
          pops++;
        end
        if (do_push) begin
          queue.push_back(wdata_i);
          pushes++;
        end
      end
      @(posedge clk);
      #0.5;
      check(op);
      if (full_o) full_seen++;
      if (op % 15000 == 0) $display("tb_lgm_fifo: %0d operations, %0d errors", op, errors);
    end

    $display("tb_lgm_fifo: %0d pushes, %0d pops, %0d cycles full, %0d ignored requests, %0d errors",
             pushes, pops, full_seen, ignored, errors);
    lgm_unit_pkg::end_test(errors != 0 || full_seen == 0 || (ILLEGAL && ignored == 0));
  end

endmodule
