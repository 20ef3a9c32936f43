// RU lookup testbench
module tb_lgm_ru_lookup
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_RUS = 16,
    parameter int unsigned VECTORS = 100000
);

  localparam int unsigned Latency = 2;

  logic                  clk = 1'b0;
  logic                  en_i;
  ru_table_t             table_i;
  logic      [ToneW-1:0] tone_i;
  logic                  hit_o;
  logic      [  RuW-1:0] ru_o;
  ru_entry_t             entry_o;

  logic                  expect_hit  [Latency];
  int                    expect_ru   [Latency];
  ru_entry_t             expect_entry[Latency];
  int                    filled;
  int                    errors;
  int                    hits;

  lgm_ru_lookup #(
      .NUM_RUS(NUM_RUS)
  ) dut (
      .clk    (clk),
      .en_i   (en_i),
      .table_i(table_i),
      .tone_i (tone_i),
      .hit_o  (hit_o),
      .ru_o   (ru_o),
      .entry_o(entry_o)
  );

  always #1 clk = ~clk;

  // Fill a random table, ranges may overlap or run past the last tone
  task automatic new_table();
    for (int ru = 0; ru < MaxRus; ru++) begin
      table_i[ru]           = ru_entry_t'($urandom());
      table_i[ru].valid     = ($urandom_range(0, 3) != 0);
      table_i[ru].length_m1 = 12'($urandom_range(0, 3) == 0 ? $urandom() : $urandom_range(0, 300));
    end
  endtask

  initial begin
    int ru_found;

    $display("tb_lgm_ru_lookup: NUM_RUS=%0d", NUM_RUS);
    errors = 0;
    filled = 0;
    hits   = 0;
    new_table();

    for (int v = 0; v < VECTORS; v++) begin

      // Apply a tone, with a new table now and then
      if ($urandom_range(0, 63) == 0) new_table();
      tone_i = ToneW'($urandom());
      en_i = ($urandom_range(0, 7) != 0);

      // Search the table in order
      ru_found = -1;
      for (int ru = NUM_RUS - 1; ru >= 0; ru--) begin
        if (table_i[ru].valid && int'(tone_i) >= int'(table_i[ru].start)
            && int'(tone_i) <= int'(table_i[ru].start) + int'(table_i[ru].length_m1)) begin
          ru_found = ru;
        end
      end
      @(posedge clk);

      if (en_i) begin
        expect_hit[1]   = expect_hit[0];
        expect_ru[1]    = expect_ru[0];
        expect_entry[1] = expect_entry[0];
        expect_hit[0]   = (ru_found >= 0);
        expect_ru[0]    = (ru_found >= 0) ? ru_found : 0;
        expect_entry[0] = (ru_found >= 0) ? table_i[ru_found] : '0;
        filled++;
      end
      #0.5;

      // Compare after two enabled cycles
      if (filled >= Latency) begin
        if (hit_o != expect_hit[1] || int'(ru_o) != expect_ru[1] || entry_o != expect_entry[1]) begin
          errors++;
          if (errors <= 10) begin
            $display("tb_lgm_ru_lookup: mismatch at vector %0d: got %0d/%0d expected %0d/%0d", v,
                     hit_o, ru_o, expect_hit[1], expect_ru[1]);
          end
        end
        if (hit_o) hits++;
      end
      if (v % 25000 == 0) $display("tb_lgm_ru_lookup: %0d tones, %0d errors", v, errors);
    end

    $display("tb_lgm_ru_lookup: %0d hits, %0d errors", hits, errors);
    lgm_unit_pkg::end_test(errors != 0);
  end

endmodule
