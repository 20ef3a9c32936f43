// Delay line in a two-port RAM
module lgm_inv_delay_ram #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // Round the entry count up to a power of two, so the pointers wrap by themselves
  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned Entries = 2 ** AddrW;

  // Check configuration
  if (DEPTH < 2) begin : g_bad_depth
    $error("lgm_inv_delay_ram: DEPTH must be at least 2");
  end

  logic             write_en_q;
  logic             read_en_q;
  logic             pointer_en_q;
  logic [AddrW-1:0] waddr_q;
  logic [AddrW-1:0] raddr_q;

  // Register the enable once per group of loads, so the RAM steps one cycle after en_i.
  // The macro write enables, the macro read enables and the pointers each have their own
  // copy, so no enable net reaches more than one group. Every copy sits in a kept process of
  // its own, because synthesis merges copies that share a process, kept or not.
  (* keep *)
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) write_en_q <= 1'b0;
    else write_en_q <= en_i;
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) read_en_q <= 1'b0;
    else read_en_q <= en_i;
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) pointer_en_q <= 1'b0;
    else pointer_en_q <= en_i;
  end

  // Keep the read pointer DEPTH-1 entries behind the write pointer, so the read
  // register adds the last stage and a read never meets the write address.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      waddr_q <= AddrW'(DEPTH - 1);
      raddr_q <= '0;
    end else if (pointer_en_q) begin
      waddr_q <= waddr_q + 1'b1;
      raddr_q <= raddr_q + 1'b1;
    end
  end

  lgm_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .we_i   (write_en_q),
      .waddr_i(waddr_q),
      .wdata_i(d_i),
      .re_i   (read_en_q),
      .raddr_i(raddr_q),
      .rdata_o(q_o)
  );

endmodule
