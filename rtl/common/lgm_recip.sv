// Reciprocal by table seed and Newton step
module lgm_recip #(
    parameter int unsigned IW = 16,
    parameter int unsigned OW = 16,
    parameter int unsigned SEEDW = 10
) (
    input  logic          clk,
    input  logic          en_i,
    input  logic [IW-1:0] x_i,
    output logic [OW-1:0] r_o
);

  // Seed, correction term and product formats
  localparam int unsigned SeedFracW = SEEDW + 2;
  localparam int unsigned SeedW = SeedFracW + 1;
  localparam int unsigned CorrFracW = OW + 2;
  localparam int unsigned CorrW = CorrFracW + 1;
  localparam int unsigned ProdFracW = IW + SeedFracW;
  localparam int unsigned ProdW = ProdFracW + 2;
  localparam int unsigned CorrShift = ProdFracW - CorrFracW;
  localparam int unsigned OutShift = SeedFracW + CorrFracW - (OW - 1);
  localparam int unsigned RoundW = SeedW + CorrW;
  localparam int unsigned TableSize = 1 << SEEDW;

  // Check configuration
  if (IW < SEEDW + 1) begin : g_bad_iw
    $error("lgm_recip: IW must exceed SEEDW");
  end
  if (ProdFracW <= CorrFracW) begin : g_bad_corr
    $error("lgm_recip: IW + SEEDW must exceed OW");
  end

  // Seed i is 1/x at the middle of its interval, rounded half up
  function automatic logic [TableSize*SeedW-1:0] seed_table();
    logic [TableSize*SeedW-1:0] table_bits;
    longint unsigned denominator;
    longint unsigned numerator;
    numerator = longint'(1) << (SeedFracW + SEEDW + 3);
    for (int i = 0; i < TableSize; i++) begin
      denominator = (longint'(1) << (SEEDW + 1)) + longint'(2 * i + 1);
      table_bits[SeedW*i+:SeedW] = SeedW'((numerator + denominator) / (2 * denominator));
    end
    return table_bits;
  endfunction

  localparam logic [TableSize*SeedW-1:0] SeedTable = seed_table();

  logic [SEEDW-1:0] seed_index;
  logic [IW-1:0]    x_q1;
  logic [SeedW-1:0] seed_q1;
  logic [ProdW-1:0] prod_q2;
  logic [SeedW-1:0] seed_q2;
  logic [CorrW-1:0] corr_q3;
  logic [SeedW-1:0] seed_q3;
  logic [RoundW:0]  result;

  assign seed_index = x_i[IW-2-:SEEDW];

  // Look up the seed
  always_ff @(posedge clk) begin
    if (en_i) begin
      x_q1    <= x_i;
      seed_q1 <= SeedTable[SeedW*seed_index+:SeedW];
    end
  end

  // Multiply x by the seed
  always_ff @(posedge clk) begin
    if (en_i) begin
      prod_q2 <= ProdW'(x_q1) * ProdW'(seed_q1);
      seed_q2 <= seed_q1;
    end
  end

  // Form 2 - x*r0, rounded half up
  always_ff @(posedge clk) begin
    if (en_i) begin
      corr_q3 <= CorrW'(((ProdW'(1) << (ProdFracW + 1)) - prod_q2 + (ProdW'(1) << (CorrShift - 1))) >> CorrShift);
      seed_q3 <= seed_q2;
    end
  end

  // Apply the correction, round and clamp below two
  assign result = ((RoundW + 1)'(seed_q3) * (RoundW + 1)'(corr_q3) + ((RoundW + 1)'(1) << (OutShift - 1))) >> OutShift;

  always_ff @(posedge clk) begin
    if (en_i) begin
      if (result > (RoundW + 1)'({OW{1'b1}})) r_o <= '1;
      else r_o <= OW'(result);
    end
  end

endmodule
