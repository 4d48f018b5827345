// Macro tiling of the 1RW RAM wrapper for the ASAP7 flow.
module lbv_ram_1rw_macro #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wr_data,
    output logic [Width-1:0] rd_data
);

  // MACRO TILES
  // The array maps to the platform's single-port RAMs, tiled in depth and width.
  localparam bit Wide = (Depth <= 256) || (Width >= 128);
  localparam int unsigned TileDepth = (Depth <= 64) ? 64 : (Wide ? 256 : 2048);
  localparam int unsigned TileWidth = (TileDepth == 2048) ? 39 : 256;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned RowTiles = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned ColTiles = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowSelW = (RowTiles > 1) ? $clog2(RowTiles) : 1;
  localparam int unsigned RowSlots = 1 << RowSelW;
  localparam int unsigned PadWidth = ColTiles * TileWidth;

  // Row slots past the last tile read as zero, so the row select never indexes past the array.
  logic [RowSlots-1:0][PadWidth-1:0] tile_rd_data;
  logic [PadWidth-1:0]               wr_data_pad;
  logic [ RowSelW-1:0]               row;
  logic [ RowSelW-1:0]               rd_row_q;
  logic                              rd_q;
  logic [   Width-1:0]               rd_hold_q;

  assign wr_data_pad = PadWidth'(wr_data);
  if (RowTiles > 1) begin : g_rows
    assign row = RowSelW'(addr >> TileAddrW);
  end else begin : g_one_row
    assign row = '0;
  end

  for (genvar r = 0; r < RowTiles; r++) begin : g_row
    logic tile_en;

    assign tile_en = en && (row == RowSelW'(r));

    for (genvar col = 0; col < ColTiles; col++) begin : g_col
      if (TileDepth == 64) begin : g_ram64
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (wr),
            .addr_in(TileAddrW'(addr)),
            .wd_in  (wr_data_pad[col*TileWidth+:TileWidth]),
            .rd_out (tile_rd_data[r][col*TileWidth+:TileWidth])
        );
      end else if (TileDepth == 256) begin : g_ram256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (wr),
            .addr_in(TileAddrW'(addr)),
            .wd_in  (wr_data_pad[col*TileWidth+:TileWidth]),
            .rd_out (tile_rd_data[r][col*TileWidth+:TileWidth])
        );
      end else begin : g_ram2048
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (wr),
            .addr_in(TileAddrW'(addr)),
            .wd_in  (wr_data_pad[col*TileWidth+:TileWidth]),
            .rd_out (tile_rd_data[r][col*TileWidth+:TileWidth])
        );
      end
    end
  end

  for (genvar r = RowTiles; r < RowSlots; r++) begin : g_empty_row
    assign tile_rd_data[r] = '0;
  end

  // READ SELECT AND HOLD
  // The macro output is only defined after a read, so the wrapper keeps the
  // last word read, as the flop array does. The select flop needs no reset
  // because its first clock edge defines it, before any read data is used.
  always_ff @(posedge clk) begin
    rd_q <= en && !wr;
    if (en && !wr) begin
      rd_row_q <= row;
    end
    if (rd_q) begin
      rd_hold_q <= tile_rd_data[rd_row_q][Width-1:0];
    end
  end

  assign rd_data = rd_q ? tile_rd_data[rd_row_q][Width-1:0] : rd_hold_q;

endmodule
