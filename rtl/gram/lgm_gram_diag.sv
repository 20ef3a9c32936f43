// Loaded Gram diagonals
module lgm_gram_diag
  import lgm_pkg::*;
  import lgm_front_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                                       clk,
    input  logic                                       rst_ni,
    input  logic                                       soft_reset_i,
    input  logic       [           10:7]               stage_valid_i,
    input  logic       [NUM_STREAMS-1:0][GramSumW-1:0] sum_q7_i,
    input  logic       [  GramDiagW-1:0]               used_q7_i,
    input  logic       [            2:0]               nstreams_q8_i,
    input  logic       [            2:0]               nstreams_q10_i,
    output gram_diag_t                                 diag_q11_o,
    output logic                                       sat_q9_o
);

  localparam int unsigned SumW = GramSumW;
  localparam int unsigned SplitW = 16;
  localparam int unsigned DiagW = GramDiagW;
  localparam int unsigned WideW = DiagW + 1;
  localparam int unsigned DiagHighW = WideW - SplitW;
  localparam int unsigned CompareLowW = DiagW / 2;
  localparam logic [DiagW-1:0] DiagMax = '1;

  // Pick the largest diagonal
  function automatic logic [DiagW-1:0] diag_max(
      input logic [MaxStreams-1:0][DiagW-1:0] values,
      input logic [MaxStreams-1:0][MaxStreams-1:0] low_greater);
    logic [MaxStreams-1:0][MaxStreams-1:0] greater;
    logic [DiagW-1:0] largest;
    logic found;
    logic wins;
    for (int i = 0; i < MaxStreams; i++) begin
      for (int j = 0; j < MaxStreams; j++) begin
        greater[i][j] = (values[i][DiagW-1:CompareLowW] > values[j][DiagW-1:CompareLowW]) ||
            ((values[i][DiagW-1:CompareLowW] == values[j][DiagW-1:CompareLowW]) &&
             low_greater[i][j]);
      end
    end
    largest = '0;
    found   = 1'b0;
    for (int i = 0; i < MaxStreams; i++) begin
      wins = 1'b1;
      for (int j = 0; j < MaxStreams; j++) begin
        if (j != i && greater[j][i]) wins = 1'b0;
      end
      if (wins && !found) begin
        largest = values[i];
        found   = 1'b1;
      end
    end
    return largest;
  endfunction

  // Loaded diagonals
  logic [DiagW-SplitW-1:0] used_high_q8;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0;
  logic [MaxStreams-1:0] diag_sat;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p_q9;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0_q9;
  logic [MaxStreams-1:0] active_q9;
  logic diag_sat_q9;

  // Largest active diagonal and replacement
  logic [MaxStreams-1:0][DiagW-1:0] masked_p;
  logic [MaxStreams-1:0][DiagW-1:0] masked_p0;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p_q10;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0_q10;
  logic [MaxStreams-1:0][MaxStreams-1:0] low_greater_p_q10;
  logic [MaxStreams-1:0][MaxStreams-1:0] low_greater_p0_q10;
  logic [MaxStreams-1:0][DiagW-1:0] masked_p_q10;
  logic [MaxStreams-1:0][DiagW-1:0] masked_p0_q10;
  logic [DiagW-1:0] largest_p;
  logic [DiagW-1:0] largest_p0;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p_q11;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0_q11;

  // Split the loading for the diagonal adds
  always_ff @(posedge clk) begin
    if (stage_valid_i[7]) used_high_q8 <= used_q7_i[DiagW-1:SplitW];
  end

  // Carry the loading for absent streams
  if (NUM_STREAMS < MaxStreams) begin : g_load_only
    logic [DiagW-1:0] used_q8;

    always_ff @(posedge clk) begin
      if (stage_valid_i[7]) used_q8 <= used_q7_i;
    end
  end

  // Load the diagonals of the built streams
  for (genvar k = 0; k < MaxStreams; k++) begin : g_diag
    if (k < NUM_STREAMS) begin : g_built
      logic [SplitW:0] low_p_q8;
      logic [SumW-1:0] sum_q8;
      logic [DiagHighW-1:0] high_p;

      // Load the low half and keep the sum for P0
      always_ff @(posedge clk) begin
        if (stage_valid_i[7]) begin
          low_p_q8 <= (SplitW + 1)'(sum_q7_i[k][SplitW-1:0]) + (SplitW + 1)'(used_q7_i[SplitW-1:0]);
          sum_q8 <= sum_q7_i[k];
        end
      end

      // Load the high half, saturating
      assign high_p = DiagHighW'(sum_q8[SumW-1:SplitW]) + DiagHighW'(used_high_q8) +
          DiagHighW'(low_p_q8[SplitW]);
      assign diag_sat[k] = high_p[DiagHighW-1];
      assign diag_p[k] = diag_sat[k] ? DiagMax : {high_p[DiagHighW-2:0], low_p_q8[SplitW-1:0]};
      assign diag_p0[k] = DiagW'(sum_q8);
    end else begin : g_absent
      // Use the loading itself for a stream that is not built, because its Gram sum is zero.
      // Such a diagonal never saturates, and its P0 diagonal is zero.
      assign diag_sat[k] = 1'b0;
      assign diag_p[k]   = g_load_only.used_q8;
      assign diag_p0[k]  = '0;
    end
  end

  // Register the loaded diagonals
  always_ff @(posedge clk) begin
    if (stage_valid_i[8]) begin
      for (int k = 0; k < MaxStreams; k++) begin
        active_q9[k] <= StreamCountW'(k) < nstreams_q8_i;
      end
      diag_p_q9  <= diag_p;
      diag_p0_q9 <= diag_p0;
    end
  end

  // Register the saturation flag
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) diag_sat_q9 <= 1'b0;
    else if (soft_reset_i) diag_sat_q9 <= 1'b0;
    else diag_sat_q9 <= stage_valid_i[8] && (diag_sat != '0);
  end

  // Mask inactive streams
  always_comb begin
    for (int k = 0; k < MaxStreams; k++) begin
      masked_p[k]  = active_q9[k] ? diag_p_q9[k] : '0;
      masked_p0[k] = active_q9[k] ? diag_p0_q9[k] : '0;
    end
  end

  // Compare the low halves
  always_ff @(posedge clk) begin
    if (stage_valid_i[9]) begin
      for (int i = 0; i < MaxStreams; i++) begin
        for (int j = 0; j < MaxStreams; j++) begin
          low_greater_p_q10[i][j] <= masked_p[i][CompareLowW-1:0] > masked_p[j][CompareLowW-1:0];
          low_greater_p0_q10[i][j] <= masked_p0[i][CompareLowW-1:0] > masked_p0[j][CompareLowW-1:0];
        end
      end
      masked_p_q10  <= masked_p;
      masked_p0_q10 <= masked_p0;
      diag_p_q10    <= diag_p_q9;
      diag_p0_q10   <= diag_p0_q9;
    end
  end

  // Finish the compares on the high halves
  assign largest_p  = diag_max(masked_p_q10, low_greater_p_q10);
  assign largest_p0 = diag_max(masked_p0_q10, low_greater_p0_q10);

  // Replace the diagonals of unused streams
  always_ff @(posedge clk) begin
    if (stage_valid_i[10]) begin
      for (int k = 0; k < MaxStreams; k++) begin
        if (nstreams_q10_i != '0 && StreamCountW'(k) >= nstreams_q10_i) begin
          diag_p_q11[k]  <= largest_p;
          diag_p0_q11[k] <= largest_p0;
        end else begin
          diag_p_q11[k]  <= diag_p_q10[k];
          diag_p0_q11[k] <= diag_p0_q10[k];
        end
      end
    end
  end

  // Send the diagonals
  assign diag_q11_o = '{p: diag_p_q11, p0: diag_p0_q11};
  assign sat_q9_o   = diag_sat_q9;

endmodule
