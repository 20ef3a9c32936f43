// Single-port RAM wrapper
module lgm_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 16
) (
    input  logic                     clk,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned FlopBits = 4096;

  // Check configuration
  if (DEPTH < 2) begin : g_bad_depth
    $error("lgm_ram_1p: DEPTH must be at least 2");
  end

  if (DEPTH * WIDTH <= FlopBits) begin : g_array

    logic [DEPTH-1:0][WIDTH-1:0] mem;

    // Write, or read into the output register
    always_ff @(posedge clk) begin
      if (en_i) begin
        if (we_i) mem[addr_i] <= wdata_i;
        else rdata_o <= mem[addr_i];
      end
    end

  end else begin : g_macro

    // Tile geometry, padded to whole macros
    localparam int unsigned TileDepth = (DEPTH <= 64) ? 64 : 256;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned TileWidth = 256;
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [ PadWidth-1:0]               wdata_pad;
    logic [TileAddrW-1:0]               tile_addr;
    logic [     RowW-1:0]               row;
    logic [     RowW-1:0]               row_q1;
    logic [     Rows-1:0][PadWidth-1:0] row_rdata;

    assign wdata_pad = PadWidth'(wdata_i);
    assign tile_addr = TileAddrW'(addr_i);

    if (Rows > 1) begin : g_row
      assign row = addr_i[AddrW-1:TileAddrW];
    end else begin : g_single_row
      assign row = '0;
    end

    // Remember the row read so that the output holds between reads
    always_ff @(posedge clk) begin
      if (en_i && !we_i) row_q1 <= row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_tile_row
      logic row_ce;

      assign row_ce = en_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_tile_col
        if (TileDepth == 64) begin : g_small
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[TileWidth*c+:TileWidth]),
              .rd_out (row_rdata[r][TileWidth*c+:TileWidth])
          );
        end else begin : g_large
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[TileWidth*c+:TileWidth]),
              .rd_out (row_rdata[r][TileWidth*c+:TileWidth])
          );
        end
      end
    end

    // Select the row read
    always_comb begin
      rdata_o = '0;
      for (int r = 0; r < Rows; r++) begin
        if (row_q1 == RowW'(r)) rdata_o = WIDTH'(row_rdata[r]);
      end
    end

  end

endmodule
