// Two-port RAM wrapper, one read and one write
module lgm_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 16
) (
    input  logic                     clk,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned FlopBits = 4096;

  // Check configuration
  if (DEPTH < 2) begin : g_bad_depth
    $error("lgm_ram_1r1w: DEPTH must be at least 2");
  end

  if (DEPTH * WIDTH <= FlopBits) begin : g_array

    logic [DEPTH-1:0][WIDTH-1:0] mem;

    // Write a word
    always_ff @(posedge clk) begin
      if (we_i) mem[waddr_i] <= wdata_i;
    end

    // Read the old contents
    always_ff @(posedge clk) begin
      if (re_i) rdata_o <= mem[raddr_i];
    end

  end else begin : g_macro

    // Pad to whole macros
    localparam int unsigned TileDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [ PadWidth-1:0]               wdata_pad;
    logic [TileAddrW-1:0]               tile_waddr;
    logic [TileAddrW-1:0]               tile_raddr;
    logic [     RowW-1:0]               wrow;
    logic [     RowW-1:0]               rrow;
    logic [     RowW-1:0]               rrow_q1;
    logic [     Rows-1:0][PadWidth-1:0] row_rdata;

    assign wdata_pad  = PadWidth'(wdata_i);
    assign tile_waddr = TileAddrW'(waddr_i);
    assign tile_raddr = TileAddrW'(raddr_i);

    if (Rows > 1) begin : g_row
      assign wrow = waddr_i[AddrW-1:TileAddrW];
      assign rrow = raddr_i[AddrW-1:TileAddrW];
    end else begin : g_single_row
      assign wrow = '0;
      assign rrow = '0;
    end

    // Hold the read row
    always_ff @(posedge clk) begin
      if (re_i) rrow_q1 <= rrow;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_tile_row
      logic row_wen;
      logic row_ren;

      assign row_wen = we_i && (wrow == RowW'(r));
      assign row_ren = re_i && (rrow == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_tile_col
        if (TileDepth == 32) begin : g_shallow
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[TileWidth*c+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][TileWidth*c+:TileWidth])
          );
        end else if (TileDepth == 64) begin : g_small
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[TileWidth*c+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][TileWidth*c+:TileWidth])
          );
        end else begin : g_large
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[TileWidth*c+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][TileWidth*c+:TileWidth])
          );
        end
      end
    end

    // Select the row read
    always_comb begin
      rdata_o = '0;
      for (int r = 0; r < Rows; r++) begin
        if (rrow_q1 == RowW'(r)) rdata_o = WIDTH'(row_rdata[r]);
      end
    end

  end

endmodule
