// Block inversion constants
package lgm_inv_pkg;

  // Internal exponent width, wide enough that no stage wraps
  localparam int unsigned ExpIntW = 12;

  // Real words of a Hermitian 2x2 block (d11, d22 and both parts of d12) and of a general one
  localparam int unsigned HermWords = 4;
  localparam int unsigned GenWords = 8;
  localparam int unsigned DiagWords = 2;

  localparam int unsigned NormLatency = 2;
  localparam int unsigned RecipLatency = 4;

  // A diagonal entry of E below 2^-CancelShift of the same entry of D counts as cancelled
  localparam int unsigned CancelShift = 16;
  localparam int unsigned CancelLatency = 2;

  // Split the multiplies wider than 16 bits, which only the 24-bit path has. At 16 bits the sum
  // of two products, at most 34 bits, fits the stage after the products.
  localparam int unsigned SplitMulW = 16;

  function automatic int unsigned mul_stages(input int unsigned width);
    return (width > SplitMulW) ? 3 : 2;
  endfunction

  // Add a 2W-bit sum in halves, with the carry in a second stage, when it passes 32 bits
  function automatic int unsigned sum_stages(input int unsigned width);
    return (2 * width > 32) ? 2 : 1;
  endfunction

  function automatic int unsigned prod_latency(input int unsigned width);
    return mul_stages(width) + sum_stages(width) + NormLatency;
  endfunction

  function automatic int unsigned sub_latency(input int unsigned width);
    return 2 + sum_stages(width) + NormLatency;
  endfunction

  function automatic int unsigned scale_latency(input int unsigned width);
    return mul_stages(width) + NormLatency;
  endfunction

  // From the lgm_inv2 input to its reciprocal output
  function automatic int unsigned recip_latency(input int unsigned width);
    return mul_stages(width) + 4 + RecipLatency;
  endfunction

  function automatic int unsigned inv2_latency(input int unsigned width);
    return 2 * mul_stages(width) + 4 + RecipLatency + NormLatency;
  endfunction

  // Stages, counted from the input of the block path, at which the operands of the first block
  // difference (E = D - X B) and of the second (F = A^-1 - Z X) are ready
  function automatic int unsigned sub_e_time(input int unsigned width);
    return NormLatency + recip_latency(width) + scale_latency(width) + prod_latency(width);
  endfunction

  function automatic int unsigned sub_f_time(input int unsigned width);
    return sub_e_time(width) + sub_latency(width) + recip_latency(width) + scale_latency(width) +
        prod_latency(width);
  endfunction

  // From the input of the unit to F, the output of the block path
  function automatic int unsigned block_path_latency(input int unsigned width);
    return NormLatency + 2 *
        (recip_latency(width) + scale_latency(width) + prod_latency(width) + sub_latency(width));
  endfunction

  // Stages from F0 to the ill-conditioned flag
  localparam int unsigned CondTailLatency = 5;

  // Condition estimate, from P0 to the ill-conditioned flag
  localparam int unsigned CondLatency = block_path_latency(lgm_pkg::CondW) + CondTailLatency;

  // Pick the context slot of a tone, slot 0 for a context outside the table
  function automatic int unsigned ctx_slot(input logic [lgm_pkg::CtxW-1:0] ctx);
    return (int'(ctx) < lgm_pkg::NumCtxSlots) ? int'(ctx) : 0;
  endfunction

  // Blocks of the inversion path with their exponent and zero flag
  typedef struct packed {
    logic [HermWords*lgm_pkg::InvW-1:0] mant;
    logic signed [ExpIntW-1:0]          exponent;
    logic                               zero;
  } herm_blk_t;

  typedef struct packed {
    logic [GenWords*lgm_pkg::InvW-1:0] mant;
    logic signed [ExpIntW-1:0]         exponent;
    logic                              zero;
  } gen_blk_t;

  // Reciprocal of a determinant with its exponent
  typedef struct packed {
    logic [lgm_pkg::InvW-1:0]  mant;
    logic signed [ExpIntW-1:0] exponent;
  } recip_blk_t;

  // Flags of one 2x2 inverse
  typedef struct packed {
    logic floored;
    logic invalid;
    logic sat;
  } inv2_flags_t;

  // Trace of P0, one bit wider than its diagonal entries
  localparam int unsigned CondTraceW = lgm_pkg::CondW + 1;

  // Blocks of the condition estimate
  typedef struct packed {
    logic [HermWords*lgm_pkg::CondW-1:0] mant;
    logic signed [ExpIntW-1:0] exponent;
  } cond_blk_t;

  typedef struct packed {
    logic [lgm_pkg::CondW-1:0] mant;
    logic signed [ExpIntW-1:0] exponent;
  } cond_recip_t;

  typedef struct packed {
    logic [HermWords*lgm_pkg::CondW-1:0] mant;
    logic signed [ExpIntW-1:0]           exponent;
    logic                                zero;
    logic                                invalid;
  } cond_inv_t;

  // Trace of P0, stream count and limit, carried beside the inversion of P0
  typedef struct packed {
    logic [CondTraceW-1:0]            trace;
    logic                             diag_bad;
    logic [lgm_pkg::StreamCountW-1:0] active;
    logic [lgm_pkg::Uf16W-1:0]        limit;
  } cond_tail_t;

  // Diagonals of F0 and S0^-1 with their flags, at the end of the inversion of P0
  typedef struct packed {
    logic [DiagWords*lgm_pkg::CondW-1:0] f0;
    logic signed [ExpIntW-1:0]           f0_exp;
    logic [DiagWords*lgm_pkg::CondW-1:0] s0i;
    logic signed [ExpIntW-1:0]           s0i_exp;
    logic                                s0i_invalid;
    logic                                a0i_invalid;
    cond_tail_t                          tail;
  } cond_diag_t;

endpackage
