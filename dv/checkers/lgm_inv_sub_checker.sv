// Block difference checkers

// Operand range of one block difference, checked only on the cycles that carry a slot
module lgm_inv_sub_checker #(
    parameter int unsigned W = 24
) (
    input logic           clk,
    input logic           valid_i,
    input logic [4*W-1:0] p_i,
    input logic [4*W-1:0] q_i
);

  logic inputs_normalized;

  // Check the top two bits of every component
  always_comb begin
    inputs_normalized = 1'b1;
    for (int n = 0; n < 4; n++) begin
      if (p_i[n*W+W-1] != p_i[n*W+W-2] || q_i[n*W+W-1] != q_i[n*W+W-2]) begin
        inputs_normalized = 1'b0;
      end
    end
  end

  // Require normalized operands, on which the 2W-bit difference relies. The block differences
  // run on every cycle, and between slots they see the held read data of a delay RAM, which
  // may be an entry never written since reset, so only a slot's own operands are checked.
  assert property (@(posedge clk) valid_i |-> inputs_normalized)
  else $error("lgm_inv_sub_checker: operand outside [-2^(W-2), 2^(W-2))");

endmodule

// Every block difference of lgm_inv4, bound to it: the slot valid that travels with the data
// qualifies the operands of each difference at the stage where they are ready. The condition
// estimate takes P0 in the same cycle as the inversion path takes A, B and D.
module lgm_inv_sub_checks
  import lgm_inv_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic                                clk,
    input logic                                rst_ni,
    input logic [lgm_wgen_pkg::InvLatency-1:0] valid_q
);

  // The slot valids start at random values and hold them until the first clock edge in reset,
  // so check only after a reset has been seen, and not during one
  logic reset_seen_q;
  logic armed;

  initial reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
  end

  assign armed = reset_seen_q && rst_ni;

  localparam int unsigned TimeSubE = sub_e_time(lgm_pkg::InvW);
  localparam int unsigned TimeSubF = sub_f_time(lgm_pkg::InvW);
  localparam int unsigned TimeSubS0 = sub_e_time(lgm_pkg::CondW);
  localparam int unsigned TimeSubF0 = sub_f_time(lgm_pkg::CondW);

  // The 2x2 build of NUM_STREAMS 1 and 2 has no block difference
  if (NUM_STREAMS > 2) begin : g_check_block
    lgm_inv_sub_checker #(
        .W(lgm_pkg::InvW)
    ) u_sub_e (
        .clk    (clk),
        .valid_i(armed && valid_q[TimeSubE-1]),
        .p_i    (g_block.u_block.u_sub_e.p_i),
        .q_i    (g_block.u_block.u_sub_e.q_i)
    );

    lgm_inv_sub_checker #(
        .W(lgm_pkg::InvW)
    ) u_sub_f (
        .clk    (clk),
        .valid_i(armed && valid_q[TimeSubF-1]),
        .p_i    (g_block.u_block.u_sub_f.p_i),
        .q_i    (g_block.u_block.u_sub_f.q_i)
    );

    lgm_inv_sub_checker #(
        .W(lgm_pkg::CondW)
    ) u_sub_s0 (
        .clk    (clk),
        .valid_i(armed && valid_q[TimeSubS0-1]),
        .p_i    (u_cond.g_block.u_block.u_sub_e.p_i),
        .q_i    (u_cond.g_block.u_block.u_sub_e.q_i)
    );

    lgm_inv_sub_checker #(
        .W(lgm_pkg::CondW)
    ) u_sub_f0 (
        .clk    (clk),
        .valid_i(armed && valid_q[TimeSubF0-1]),
        .p_i    (u_cond.g_block.u_block.u_sub_f.p_i),
        .q_i    (u_cond.g_block.u_block.u_sub_f.q_i)
    );
  end else begin : g_no_block
    logic unused_valid;
    assign unused_valid = ^{valid_q, armed};
  end

endmodule
