// Single-port RAM wrapper
module lgm_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 16
) (
    input  logic                     clk,
    input  logic                     rst_ni,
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
    logic                        unused_reset;

    assign unused_reset = rst_ni;

    // Write or read
    always_ff @(posedge clk) begin
      if (en_i) begin
        if (we_i) mem[addr_i] <= wdata_i;
        else rdata_o <= mem[addr_i];
      end
    end

  end else begin : g_macro

    // Pad to whole macros
    localparam int unsigned TileDepth = (DEPTH <= 64) ? 64 : 256;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned TileWidth = 256;
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [ PadWidth-1:0]                wdata_pad;
    logic [TileAddrW-1:0]                tile_addr;
    logic [     RowW-1:0]                row;
    logic [     Rows-1:0][ PadWidth-1:0] row_rdata;
    logic [     Cols-1:0][TileWidth-1:0] col_rdata;

    assign wdata_pad = PadWidth'(wdata_i);
    assign tile_addr = TileAddrW'(addr_i);

    if (Rows > 1) begin : g_row
      logic [Rows-1:0] row_hot;

      assign row = addr_i[AddrW-1:TileAddrW];

      // Decode the row read
      always_comb begin
        for (int r = 0; r < Rows; r++) row_hot[r] = row == RowW'(r);
      end

      // Select the row per column
      // Each column keeps its own copy of the row select beside its macros, and keep stops
      // synthesis from merging the copies. The select holds between reads, as does the output.
      for (genvar c = 0; c < Cols; c++) begin : g_col_select
        logic [Rows-1:0] col_row_q1;

        (* keep *)
        always_ff @(posedge clk or negedge rst_ni) begin
          if (!rst_ni) col_row_q1 <= '0;
          else if (en_i && !we_i) col_row_q1 <= row_hot;
        end

        always_comb begin
          col_rdata[c] = '0;
          for (int r = 0; r < Rows; r++) begin
            col_rdata[c] = col_rdata[c]
                | ({TileWidth{col_row_q1[r]}} & row_rdata[r][TileWidth*c+:TileWidth]);
          end
        end
      end

    end else begin : g_single_row
      logic unused_reset;

      assign unused_reset = rst_ni;
      assign row = '0;
      assign col_rdata = row_rdata[0];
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

    assign rdata_o = WIDTH'(col_rdata);

  end

endmodule
