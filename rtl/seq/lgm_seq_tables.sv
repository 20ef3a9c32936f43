// RU table snapshots
module lgm_seq_tables
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic snap_write_i,
    input logic [SlotW-1:0] tail_slot_i,
    input ru_table_t table_new_i,
    output ru_table_t [NumContexts-1:0] tables_o
);

  ru_table_t [NumContexts-1:0] tables_q;

  // Copy the RU table at acceptance
  always_ff @(posedge clk) begin
    for (int s = 0; s < NumContexts; s++) begin
      if (snap_write_i && (tail_slot_i == SlotW'(s))) tables_q[s] <= table_new_i;
    end
  end

  assign tables_o = tables_q;

endmodule
