// Macro tiling of the 1R1W RAM wrapper for the ASAP7 flow.
module lbv_ram_1r1w_macro #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  // MACRO TILES
  // The array maps to the platform's 1R1W register files, tiled in depth and width.
  localparam int unsigned TileDepth = (Depth <= 32) ? 32 : ((Depth <= 64) ? 64 : 128);
  localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned RowTiles = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned ColTiles = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowSelW = (RowTiles > 1) ? $clog2(RowTiles) : 1;
  localparam int unsigned RowSlots = 1 << RowSelW;
  localparam int unsigned PadWidth = ColTiles * TileWidth;

  // Row slots past the last tile read as zero, so the row select never indexes past the array.
  logic [RowSlots-1:0][PadWidth-1:0] tile_rd_data;
  logic [PadWidth-1:0]               wr_data_pad;
  logic [ RowSelW-1:0]               wr_row;
  logic [ RowSelW-1:0]               rd_row;
  logic [ RowSelW-1:0]               rd_row_q;
  logic                              rd_en_q;
  logic [   Width-1:0]               rd_hold_q;

  assign wr_data_pad = PadWidth'(wr_data);
  if (RowTiles > 1) begin : g_rows
    assign wr_row = RowSelW'(wr_addr >> TileAddrW);
    assign rd_row = RowSelW'(rd_addr >> TileAddrW);
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  for (genvar row = 0; row < RowTiles; row++) begin : g_row
    logic tile_wr;
    logic tile_rd;

    assign tile_wr = wr_en && (wr_row == RowSelW'(row));
    assign tile_rd = rd_en && (rd_row == RowSelW'(row));

    for (genvar col = 0; col < ColTiles; col++) begin : g_col
      if (TileDepth == 32) begin : g_rf32
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (tile_rd),
            .raddr_in (TileAddrW'(rd_addr)),
            .rdata_out(tile_rd_data[row][col*TileWidth+:TileWidth]),
            .wen_in   (tile_wr),
            .waddr_in (TileAddrW'(wr_addr)),
            .wdata_in (wr_data_pad[col*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end else if (TileDepth == 64) begin : g_rf64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (tile_rd),
            .raddr_in (TileAddrW'(rd_addr)),
            .rdata_out(tile_rd_data[row][col*TileWidth+:TileWidth]),
            .wen_in   (tile_wr),
            .waddr_in (TileAddrW'(wr_addr)),
            .wdata_in (wr_data_pad[col*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end else begin : g_rf128
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (tile_rd),
            .raddr_in (TileAddrW'(rd_addr)),
            .rdata_out(tile_rd_data[row][col*TileWidth+:TileWidth]),
            .wen_in   (tile_wr),
            .waddr_in (TileAddrW'(wr_addr)),
            .wdata_in (wr_data_pad[col*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end
  end

  for (genvar row = RowTiles; row < RowSlots; row++) begin : g_empty_row
    assign tile_rd_data[row] = '0;
  end

  // READ SELECT AND HOLD
  // The macro output is only defined after a read, so the wrapper keeps the
  // last word read, as the flop array does. The select flop needs no reset
  // because its first clock edge defines it, before any read data is used.
  always_ff @(posedge clk) begin
    rd_en_q <= rd_en;
    if (rd_en) begin
      rd_row_q <= rd_row;
    end
    if (rd_en_q) begin
      rd_hold_q <= tile_rd_data[rd_row_q][Width-1:0];
    end
  end

  assign rd_data = rd_en_q ? tile_rd_data[rd_row_q][Width-1:0] : rd_hold_q;

endmodule
