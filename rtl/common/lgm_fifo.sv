// First-word fall-through FIFO
module lgm_fifo #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 32
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       push_i,
    input  logic [          WIDTH-1:0] wdata_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          WIDTH-1:0] rdata_o,
    output logic                       empty_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned FlopBits = 4096;

  // Check configuration
  if (DEPTH < 2) begin : g_bad_depth
    $error("lgm_fifo: DEPTH must be at least 2");
  end

  logic push_accept;
  logic pop_accept;

  assign push_accept = push_i && !full_o;
  assign pop_accept  = pop_i && !empty_o;

  // Track the occupancy
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else if (clear_i) begin
      count_o <= '0;
    end else if (push_accept != pop_accept) begin
      if (push_accept) count_o <= count_o + CountW'(1);
      else count_o <= count_o - CountW'(1);
    end
  end

  assign full_o = (count_o == CountW'(DEPTH));

  // Advance a pointer
  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + PtrW'(1);
  endfunction

  if (DEPTH * WIDTH <= FlopBits) begin : g_flops

    logic [DEPTH-1:0][WIDTH-1:0] mem;
    logic [PtrW-1:0] wr_ptr;
    logic [PtrW-1:0] rd_ptr;

    // Move the pointers
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else if (clear_i) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else begin
        if (push_accept) wr_ptr <= next_ptr(wr_ptr);
        if (pop_accept) rd_ptr <= next_ptr(rd_ptr);
      end
    end

    // Store the pushed word
    always_ff @(posedge clk) begin
      if (push_accept) mem[wr_ptr] <= wdata_i;
    end

    assign rdata_o = mem[rd_ptr];
    assign empty_o = (count_o == '0);

  end else begin : g_ram

    // Prefetch into head registers
    // The head is always in a register, and a word pushed into an empty FIFO bypasses the RAM.
    localparam int unsigned HeadCount = 2;
    localparam int unsigned HeadCountW = $clog2(HeadCount + 1);

    logic [      PtrW-1:0]            wr_ptr;
    logic [      PtrW-1:0]            rd_ptr;
    logic [    CountW-1:0]            ram_count;
    logic                             read_pending;
    logic [HeadCountW-1:0]            head_count;
    logic [ HeadCount-1:0][WIDTH-1:0] head_data;
    logic [     WIDTH-1:0]            ram_rdata;
    logic [HeadCountW-1:0]            head_kept;
    logic                             bypass;
    logic                             ram_write;
    logic                             ram_read;

    // Route the words
    assign head_kept = head_count - {1'b0, pop_accept};
    assign bypass = push_accept && (ram_count == '0)
        && (head_kept + {1'b0, read_pending} < HeadCountW'(HeadCount));
    assign ram_write = push_accept && !bypass;
    assign ram_read = (ram_count != '0)
        && (head_kept + {1'b0, read_pending} < HeadCountW'(HeadCount));

    lgm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .we_i   (ram_write),
        .waddr_i(wr_ptr),
        .wdata_i(wdata_i),
        .re_i   (ram_read),
        .raddr_i(rd_ptr),
        .rdata_o(ram_rdata)
    );

    // Move the RAM pointers
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr       <= '0;
        rd_ptr       <= '0;
        ram_count    <= '0;
        read_pending <= 1'b0;
      end else if (clear_i) begin
        wr_ptr       <= '0;
        rd_ptr       <= '0;
        ram_count    <= '0;
        read_pending <= 1'b0;
      end else begin
        if (ram_write) wr_ptr <= next_ptr(wr_ptr);
        if (ram_read) rd_ptr <= next_ptr(rd_ptr);
        if (ram_write && !ram_read) ram_count <= ram_count + CountW'(1);
        else if (!ram_write && ram_read) ram_count <= ram_count - CountW'(1);
        read_pending <= ram_read;
      end
    end

    // Refill the head registers
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        head_count <= '0;
      end else if (clear_i) begin
        head_count <= '0;
      end else begin
        head_count <= head_kept + {1'b0, read_pending} + {1'b0, bypass};
      end
    end

    always_ff @(posedge clk) begin
      if (pop_accept) head_data[0] <= head_data[1];

      if (read_pending) head_data[head_kept[0]] <= ram_rdata;

      if (bypass) head_data[head_kept[0]|read_pending] <= wdata_i;
    end

    assign rdata_o = head_data[0];
    assign empty_o = (head_count == '0);

  end

endmodule
