// RU range lookup
module lgm_ru_lookup
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_RUS = 16
) (
    input  logic                  clk,
    input  logic                  en_i,
    input  ru_table_t             table_i,
    input  logic      [ToneW-1:0] tone_i,
    output logic                  hit_o,
    output logic      [  RuW-1:0] ru_o,
    output ru_entry_t             entry_o
);

  // Check configuration
  if (NUM_RUS < 1 || NUM_RUS > MaxRus) begin : g_bad_rus
    $error("lgm_ru_lookup: NUM_RUS must lie in 1..MaxRus");
  end

  logic      [NUM_RUS-1:0] match;
  logic      [NUM_RUS-1:0] match_q1;
  ru_entry_t [NUM_RUS-1:0] table_q1;

  // Compare every range
  always_comb begin
    for (int ru = 0; ru < NUM_RUS; ru++) begin
      match[ru] = table_i[ru].valid
          && ({1'b0, tone_i} >= {1'b0, table_i[ru].start})
          && ({1'b0, tone_i} <= {1'b0, table_i[ru].start} + {1'b0, table_i[ru].length_m1});
    end
  end

  // Register the table with the compares, so that a table change between tones is safe.
  always_ff @(posedge clk) begin
    if (en_i) begin
      match_q1 <= match;
      table_q1 <= table_i[NUM_RUS-1:0];
    end
  end

  // Pick the first matching entry
  always_ff @(posedge clk) begin
    if (en_i) begin
      hit_o   <= |match_q1;
      ru_o    <= '0;
      entry_o <= '0;
      for (int ru = NUM_RUS - 1; ru >= 0; ru--) begin
        if (match_q1[ru]) begin
          ru_o    <= RuW'(ru);
          entry_o <= table_q1[ru];
        end
      end
    end
  end

endmodule
