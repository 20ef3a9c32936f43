// FIFO word tracker for proofs
module lgm_formal_fifo_track #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_ni,
    input logic clear_i,
    input logic track_i,
    input logic push_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic pop_i,
    input logic [WIDTH-1:0] rdata_i,
    input logic [$clog2(DEPTH+1)-1:0] count_i,
    input logic [$clog2(DEPTH)-1:0] wr_ptr_i,
    input logic [$clog2(DEPTH)-1:0] rd_ptr_i,
    input logic [$clog2(DEPTH+1)-1:0] ram_count_i,
    input logic read_pending_i,
    input logic [1:0] head_count_i,
    input logic [1:0][WIDTH-1:0] head_data_i,
    input logic [WIDTH-1:0] ram_rdata_i,
    input logic ram_write_i,
    input logic ram_read_i,
    output logic inside_o,
    output logic leave_o,
    output logic [$clog2(DEPTH+1)-1:0] ahead_o,
    output logic [WIDTH-1:0] word_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned SumW = CountW + 1;

  logic push_accept;
  logic pop_accept;
  logic [SumW-1:0] front_count;

  logic inside_q;
  logic [CountW-1:0] ahead_q;
  logic [WIDTH-1:0] word_q;
  logic in_ram_q;
  logic [PtrW-1:0] addr_q;
  logic reading_q;

  assign push_accept = push_i && (count_i != CountW'(DEPTH));
  assign pop_accept = pop_i && (count_i != '0);
  assign front_count = SumW'(head_count_i) + SumW'(read_pending_i);

  assign inside_o = inside_q;
  assign leave_o = inside_q && pop_accept && (ahead_q == '0);
  assign ahead_o = ahead_q;
  assign word_o = word_q;

  // Follow the tracked word from its push to its pop
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q  <= 1'b0;
      ahead_q   <= '0;
      in_ram_q  <= 1'b0;
      addr_q    <= '0;
      reading_q <= 1'b0;
    end else if (clear_i) begin
      inside_q  <= 1'b0;
      in_ram_q  <= 1'b0;
      reading_q <= 1'b0;
    end else begin
      if (track_i && push_accept) begin
        inside_q <= 1'b1;
        ahead_q  <= count_i - CountW'(pop_accept);
      end else if (leave_o) begin
        inside_q <= 1'b0;
      end else if (inside_q && pop_accept) begin
        ahead_q <= ahead_q - CountW'(1);
      end

      // Remember the RAM row of the word until it is written again
      if (track_i && push_accept && ram_write_i) begin
        in_ram_q <= 1'b1;
        addr_q   <= wr_ptr_i;
      end else if (ram_write_i && (wr_ptr_i == addr_q)) begin
        in_ram_q <= 1'b0;
      end
      reading_q <= ram_read_i && in_ram_q && (rd_ptr_i == addr_q);
    end
  end

  always_ff @(posedge clk) begin
    if (track_i && push_accept) word_q <= wdata_i;
  end

  // Return the remembered word from a read of its row, any word from other rows
  always @(posedge clk) begin
    if (rst_ni && !clear_i && read_pending_i && reading_q) assume (ram_rdata_i == word_q);
  end

  // Keep the word where the counts place it
  always @(posedge clk) begin
    if (rst_ni && !clear_i) begin
      fifo_count :
      assert ((SumW'(count_i) == front_count + SumW'(ram_count_i))
                           && (count_i <= CountW'(DEPTH)) && (front_count <= SumW'(2))
                           && ((ram_count_i == '0) || (front_count == SumW'(2))));
      fifo_pointers : assert (PtrW'(ram_count_i) == wr_ptr_i - rd_ptr_i);
      if (inside_q) begin
        fifo_ahead : assert (ahead_q < count_i);
        if (SumW'(ahead_q) < SumW'(head_count_i)) begin
          fifo_head : assert (head_data_i[ahead_q[0]] == word_q);
        end
        if ((SumW'(ahead_q) == SumW'(head_count_i)) && read_pending_i) begin
          fifo_read : assert (reading_q);
        end
        if (SumW'(ahead_q) >= front_count) begin
          fifo_ram :
          assert (in_ram_q && (addr_q == rd_ptr_i + PtrW'(SumW'(ahead_q) - front_count)));
        end
        if (ahead_q == '0) fifo_front : assert (rdata_i == word_q);
      end
    end
  end

endmodule
