// Reciprocal by table seed and Newton step
module lgm_recip #(
    parameter int unsigned IW = 16,
    parameter int unsigned OW = 16,
    parameter int unsigned SEEDW = 10
) (
    input  logic          clk,
    input  logic [IW-1:0] x_i,
    output logic [OW-1:0] r_o
);

  // Fixed-point formats
  localparam int unsigned SeedFracW = SEEDW + 2;
  localparam int unsigned SeedW = SeedFracW + 1;
  localparam int unsigned CorrFracW = OW + 2;
  localparam int unsigned ProdFracW = IW + SeedFracW;
  localparam int unsigned CorrShift = ProdFracW - CorrFracW;
  localparam int unsigned OutShift = SeedFracW + CorrFracW - (OW - 1);
  localparam int unsigned TableSize = 1 << SEEDW;
  localparam int unsigned RomLimitBits = 4096;

  // Only the low ErrW bits of x*seed are formed. The seed is within 0.63 * 2^-SEEDW of 1/x,
  // so x*seed differs from one by less than 2^-SEEDW and that signed difference fits in them.
  localparam int unsigned ErrW = ProdFracW - SEEDW + 1;
  localparam int unsigned StepW = ErrW - CorrShift;
  localparam int unsigned TermW = SeedW + StepW + 1;
  localparam int unsigned ResultW = OW + 1;

  // Check configuration
  if (IW < SEEDW + 1) begin : g_bad_iw
    $error("lgm_recip: IW must exceed SEEDW");
  end
  if (ProdFracW <= CorrFracW) begin : g_bad_corr
    $error("lgm_recip: IW + SEEDW must exceed OW");
  end
  if (CorrFracW < OutShift) begin : g_bad_ow
    $error("lgm_recip: OW must be at least SEEDW + 3");
  end

  // Size the seed banks
  function automatic int unsigned bank_index_width();
    int unsigned width;
    width = SEEDW;
    while (width > 0 && (1 << width) * SeedW > RomLimitBits) width--;
    return width;
  endfunction

  // Seeds are split into banks because synthesis refuses an inferred ROM above 4,096 bits.
  localparam int unsigned BankIndexW = bank_index_width();
  localparam int unsigned BankSize = 1 << BankIndexW;
  localparam int unsigned Banks = TableSize / BankSize;
  localparam int unsigned BankSelW = (Banks > 1) ? $clog2(Banks) : 1;

  // Build a seed bank
  // Each seed is 1/x at the middle of its interval, rounded half up.
  function automatic logic [BankSize*SeedW-1:0] seed_bank(input int unsigned bank);
    logic [BankSize*SeedW-1:0] table_bits;
    longint unsigned denominator;
    longint unsigned numerator;
    longint unsigned index;
    numerator = longint'(1) << (SeedFracW + SEEDW + 3);
    for (int unsigned i = 0; i < BankSize; i++) begin
      index = longint'(BankSize * bank) + longint'(i);
      denominator = (longint'(1) << (SEEDW + 1)) + 2 * index + 1;
      table_bits[SeedW*i+:SeedW] = SeedW'((numerator + denominator) / (2 * denominator));
    end
    return table_bits;
  endfunction

  logic        [   SEEDW-1:0]            seed_index;
  logic        [   Banks-1:0][SeedW-1:0] bank_seed;
  logic        [BankSelW-1:0]            bank_sel;
  logic        [      IW-1:0]            x_q1;
  logic        [   SeedW-1:0]            seed_q1;
  logic        [    ErrW-1:0]            err_q2;
  logic        [   SeedW-1:0]            seed_q2;
  logic signed [   StepW-1:0]            step;
  logic signed [   TermW-1:0]            term_q3;
  logic        [   SeedW-1:0]            seed_q3;
  logic        [ ResultW-1:0]            result;

  assign seed_index = x_i[IW-2-:SEEDW];

  // Read every bank
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    localparam logic [BankSize*SeedW-1:0] SeedBank = seed_bank(b);

    if (BankIndexW > 0) begin : g_lookup
      assign bank_seed[b] = SeedBank[SeedW*seed_index[BankIndexW-1:0]+:SeedW];
    end else begin : g_single
      assign bank_seed[b] = SeedBank;
    end
  end

  if (Banks > 1) begin : g_bank_sel
    assign bank_sel = seed_index[SEEDW-1:BankIndexW];
  end else begin : g_one_bank
    assign bank_sel = '0;
  end

  // Look up the seed
  always_ff @(posedge clk) begin
    x_q1    <= x_i;
    seed_q1 <= bank_seed[bank_sel];
  end

  // Multiply x by the seed
  // The bias rounds the step half up.
  always_ff @(posedge clk) begin
    err_q2  <= ErrW'(x_q1) * ErrW'(seed_q1) + ((ErrW'(1) << (CorrShift - 1)) - ErrW'(1));
    seed_q2 <= seed_q1;
  end

  // Scale the step
  // The step is chosen so that 2 - x*r0 = 1 - step.
  assign step = StepW'($signed(err_q2) >>> CorrShift);

  // Multiply seed by step
  always_ff @(posedge clk) begin
    term_q3 <= (TermW'(1) << (OutShift - 1)) - TermW'(seed_q2) * TermW'(step);
    seed_q3 <= seed_q2;
  end

  // Round and clamp below two
  assign result = (ResultW'(seed_q3) << (CorrFracW - OutShift)) + ResultW'(term_q3 >>> OutShift);

  always_ff @(posedge clk) begin
    if (result[OW]) r_o <= '1;
    else r_o <= result[OW-1:0];
  end

endmodule
