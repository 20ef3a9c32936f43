// Condition estimate from the unloaded Gram matrix, on block A0 alone at NUM_STREAMS 1 and 2
module lgm_inv_cond
  import lgm_pkg::*;
  import lgm_inv_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic                          slot_en_i,
    input  cond_gram_t                    p0_i,
    input  logic       [StreamCountW-1:0] nstreams_i,
    input  logic       [       Uf16W-1:0] limit_i,
    output logic                          ill_cond_o
);

  localparam int unsigned W = CondW;
  localparam int unsigned TraceW = CondTraceW;
  // Real words above the diagonal of P0, six complex entries
  localparam int unsigned OffWords = 12;

  // Stage at which each block is ready, counted from the input
  localparam int unsigned TimeIn = NormLatency;
  localparam int unsigned TimeA0i = TimeIn + inv2_latency(W);
  localparam int unsigned TimeF0 = block_path_latency(W);

  // Build the block path only where a tone can have more than two streams. With at most two
  // active streams B0 is zero, so F0 equals A0^-1 and S0^-1 is not read: the 2x2 build inverts
  // A0 alone, forms the flag from A0^-1, and delays the flag to CondLatency.
  localparam bit BlockPath = NUM_STREAMS > 2;
  localparam int unsigned TimeLast = BlockPath ? TimeF0 : TimeA0i;

  // The stage registers have no enable and run on every cycle, and only the delay RAMs step,
  // one cycle after slot_en_i. The Gram input is held while idle, so the stages settle and stop
  // toggling.

  logic        [  OffWords*W-1:0] off_flat;
  logic        [ HermWords*W-1:0] a0_blk;

  cond_blk_t                      a0_norm;

  logic        [StreamCountW-1:0] cfg_active_q1;
  logic        [       Uf16W-1:0] cfg_limit_q1;
  cond_tail_t                     tail_q2;

  cond_recip_t                    recip_a0;
  cond_inv_t                      a0i;

  logic        [StreamCountW-1:0] active_in;
  logic signed [           W-1:0] diag_used           [MaxStreams];
  logic                           diag_bad;
  logic signed [        TraceW:0] trace_low_q1;
  logic signed [        TraceW:0] trace_high_q1;
  logic                           diag_bad_q1;
  cond_diag_t                     inv_tail_diag;
  logic                           ill_cond_q5;

  // Outputs the estimate does not need
  logic                           unused_a0_norm_zero;
  logic                           unused_a0i_floored;
  logic                           unused_a0i_sat;
  logic                           unused_exponent;

  assign unused_exponent = ^p0_i.exponent;

  // Split P0 into its blocks, element j of off at bits [16j +: 16]
  assign off_flat = p0_i.off;
  assign a0_blk = {off_flat[1*W+:W], off_flat[0*W+:W], p0_i.d22, p0_i.d11};

  lgm_inv_norm #(
      .N (HermWords),
      .WI(W),
      .FI(W - 1),
      .W (W)
  ) u_norm_a0 (
      .clk   (clk),
      .x_i   (a0_blk),
      .exp_i ('0),
      .y_o   (a0_norm.mant),
      .exp_o (a0_norm.exponent),
      .zero_o(unused_a0_norm_zero)
  );

  // Invert A0
  lgm_inv2 #(
      .W(W)
  ) u_inv2_a0 (
      .clk        (clk),
      .herm_i     (a0_norm.mant),
      .exp_i      (a0_norm.exponent),
      .floor_i    ('0),
      .recip_o    (recip_a0.mant),
      .recip_exp_o(recip_a0.exponent),
      .herm_o     (a0i.mant),
      .exp_o      (a0i.exponent),
      .zero_o     (a0i.zero),
      .floored_o  (unused_a0i_floored),
      .invalid_o  (a0i.invalid),
      .sat_o      (unused_a0i_sat)
  );

  // Keep the streams of the tone, at most NUM_STREAMS
  assign active_in = (nstreams_i > StreamCountW'(NUM_STREAMS)) ? StreamCountW'(NUM_STREAMS) : nstreams_i;

  // Zero the diagonals of inactive streams
  always_comb begin
    diag_used[0] = p0_i.d11;
    diag_used[1] = (active_in > 1) ? p0_i.d22 : '0;
    diag_used[2] = (active_in > 2) ? p0_i.d33 : '0;
    diag_used[3] = (active_in > 3) ? p0_i.d44 : '0;
    diag_bad = p0_i.d11 <= 0 || (active_in > 1 && p0_i.d22 <= 0) ||
        (active_in > 2 && p0_i.d33 <= 0) || (active_in > 3 && p0_i.d44 <= 0);
  end

  // Add the diagonals in pairs
  always_ff @(posedge clk) begin
    trace_low_q1  <= (TraceW + 1)'(diag_used[0]) + (TraceW + 1)'(diag_used[1]);
    trace_high_q1 <= (TraceW + 1)'(diag_used[2]) + (TraceW + 1)'(diag_used[3]);
    diag_bad_q1   <= diag_bad;
    cfg_active_q1 <= active_in;
    cfg_limit_q1  <= limit_i;
  end

  // Finish the trace, which fits TraceW bits unsigned unless the tone is bad
  always_ff @(posedge clk) begin
    tail_q2 <= '{
        trace: TraceW'(trace_low_q1 + trace_high_q1),
        diag_bad: diag_bad_q1,
        active: cfg_active_q1,
        limit: cfg_limit_q1
    };
  end


  if (BlockPath) begin : g_block
    // Form X0, S0^-1, Z0 and F0 from blocks B0 and D0
    cond_tail_t tail_e;
    cond_tail_t tail_f0;
    inv2_flags_t flags_s0i;
    inv2_flags_t flags_a0i;
    logic [HermWords*W-1:0] f0;
    logic signed [ExpIntW-1:0] f0_exp;
    logic [HermWords*W-1:0] s0i;
    logic signed [ExpIntW-1:0] s0i_exp;
    logic unused_f0_zero;
    logic [GenWords*W-1:0] unused_z0;
    logic signed [ExpIntW-1:0] unused_z0_exp;
    logic unused_z0_zero;
    logic unused_s0i_zero;

    // Blocks and flags that the estimate does not read
    logic unused_block;

    assign unused_block = ^{
      tail_e,
      flags_s0i.floored,
      flags_s0i.sat,
      flags_a0i.floored,
      flags_a0i.sat,
      f0[HermWords*W-1:DiagWords*W],
      s0i[HermWords*W-1:DiagWords*W]
    };

    lgm_inv_block #(
        .W        (W),
        .SIDE_W   ($bits(cond_tail_t)),
        .INVERSION(1'b0)
    ) u_block (
        .clk            (clk),
        .rst_ni         (rst_ni),
        .pipe_en_i      (slot_en_i),
        .b_i            (off_flat[2*W+:GenWords*W]),
        .b_exp_i        ('0),
        .d_i            ({off_flat[11*W+:W], off_flat[10*W+:W], p0_i.d44, p0_i.d33}),
        .d_exp_i        ('0),
        .a_norm_q2_i    (a0_norm.mant),
        .a_norm_exp_q2_i(a0_norm.exponent),
        .side_q2_i      (tail_q2),
        .recip_a_i      (recip_a0.mant),
        .recip_a_exp_i  (recip_a0.exponent),
        .a_inv_i        (a0i.mant),
        .a_inv_exp_i    (a0i.exponent),
        .a_inv_zero_i   (a0i.zero),
        .flags_a_i      ('{floored: 1'b0, invalid: a0i.invalid, sat: 1'b0}),
        .side_e_o       (tail_e),
        .floor_e_i      ('0),
        .f_o            (f0),
        .f_exp_o        (f0_exp),
        .f_zero_o       (unused_f0_zero),
        .z_o            (unused_z0),
        .z_exp_o        (unused_z0_exp),
        .z_zero_o       (unused_z0_zero),
        .e_inv_o        (s0i),
        .e_inv_exp_o    (s0i_exp),
        .e_inv_zero_o   (unused_s0i_zero),
        .flags_e_o      (flags_s0i),
        .flags_a_o      (flags_a0i),
        .side_o         (tail_f0)
    );

    // Keep the diagonals and the invalid flags
    assign inv_tail_diag = '{
            f0: f0[DiagWords*W-1:0],
            f0_exp: f0_exp,
            s0i: s0i[DiagWords*W-1:0],
            s0i_exp: s0i_exp,
            s0i_invalid: flags_s0i.invalid,
            a0i_invalid: flags_a0i.invalid,
            tail: tail_f0
        };
  end else begin : g_2x2
    cond_tail_t tail_ai;

    // Blocks B0 and D0, which are zero and unread at two active streams, the reciprocal of
    // det(A0), which only X0 needs, the off-diagonal of A0^-1, and the slot enable, which only
    // the RAMs need
    logic       unused_blocks;

    assign unused_blocks = ^{off_flat[OffWords*W-1:2*W], p0_i.d33, p0_i.d44, recip_a0,
                             a0i.mant[HermWords*W-1:DiagWords*W], a0i.zero, slot_en_i, rst_ni};

    // Bring the trace and the configuration to A0^-1
    lgm_inv_delay #(
        .WIDTH($bits(cond_tail_t)),
        .DEPTH(TimeA0i - TimeIn)
    ) u_delay_tail (
        .clk(clk),
        .d_i(tail_q2),
        .q_o(tail_ai)
    );

    // F0 = A0^-1, and S0^-1 is read only with a third active stream
    assign inv_tail_diag = '{
            f0: a0i.mant[DiagWords*W-1:0],
            f0_exp: a0i.exponent,
            s0i: '0,
            s0i_exp: '0,
            s0i_invalid: 1'b0,
            a0i_invalid: a0i.invalid,
            tail: tail_ai
        };
  end

  // Compare the trace product with the limit
  lgm_inv_cond_tail u_tail (
      .clk          (clk),
      .diag_i       (inv_tail_diag),
      .ill_cond_q5_o(ill_cond_q5)
  );

  // Bring the flag to CondLatency
  if (CondLatency > TimeLast + CondTailLatency) begin : g_delay_ill_cond
    lgm_inv_delay #(
        .WIDTH(1),
        .DEPTH(CondLatency - TimeLast - CondTailLatency)
    ) u_delay_ill_cond (
        .clk(clk),
        .d_i(ill_cond_q5),
        .q_o(ill_cond_o)
    );
  end else begin : g_ill_cond_on_time
    assign ill_cond_o = ill_cond_q5;
  end

endmodule
