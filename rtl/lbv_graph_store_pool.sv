// Graph record pool: stages table 0 entries from the table bus and stores them whole.
module lbv_graph_store_pool
  import lbv_pkg::*;
#(
    parameter  int unsigned NumRecords = 768,
    localparam int unsigned StoredW    = 33    // data and parity
) (
    input  logic                                     clk,
    input  logic                                     regs_all_tbl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the graph pool has one bank
    input  tbl_wr_t                                  regs_all_tbl,
    /* verilator lint_on UNUSEDSIGNAL */
    // record read, data one cycle later
    output logic                                     pool_busy,
    input  logic                                     issue_pool_rd_en,
    input  logic    [         RecW-1:0]              issue_pool_rd_addr,
    output logic    [GraphRecWords-1:0][StoredW-1:0] pool_issue_rd_word,
    // group_last of any record
    input  logic    [         RecW-1:0]              issue_pool_gl_addr,
    output logic                                     pool_issue_gl
);

  localparam int unsigned TileWords = 9;
  localparam int unsigned NumTiles = (GraphRecWords + TileWords - 1) / TileWords;
  localparam int unsigned PoolAddrW = (NumRecords > 1) ? $clog2(NumRecords) : 1;
  localparam int unsigned GroupLastBit = GraphRecBits - 1;

  // STAGING
  // Words are staged in order and the entry goes to the pool whole with its last word, so an
  // entry that is restarted or abandoned never reaches the records that issue reads.
  logic [GraphRecWords-1:0][StoredW-1:0] stage_q;
  logic [GraphRecWords-1:0][StoredW-1:0] entry_word;
  logic tbl_graph;
  logic tbl_commit;

  assign tbl_graph = regs_all_tbl_valid && (regs_all_tbl.table_id == TblGraph)
                     && (int'(regs_all_tbl.word) < GraphRecWords);
  assign tbl_commit = tbl_graph && regs_all_tbl.last && (int'(regs_all_tbl.entry) < NumRecords);

  always_ff @(posedge clk) begin
    for (int k = 0; k < GraphRecWords; k++) begin
      if (tbl_graph && (int'(regs_all_tbl.word) == k)) begin
        stage_q[k] <= {regs_all_tbl.parity, regs_all_tbl.data};
      end
    end
  end

  always_comb begin
    for (int k = 0; k < GraphRecWords; k++) begin
      entry_word[k] = (int'(regs_all_tbl.word) == k) ? {regs_all_tbl.parity, regs_all_tbl.data}
                                                     : stage_q[k];
    end
  end

  // RECORD TILES
  // A committing entry takes the single port for its cycle, and issue fetches nothing then.
  logic [PoolAddrW-1:0] tile_addr;
  logic [NumTiles*TileWords-1:0][StoredW-1:0] tile_wr_word;
  logic [NumTiles*TileWords-1:0][StoredW-1:0] tile_rd_word;

  logic read_in_range;

  assign pool_busy = tbl_commit;
  assign read_in_range = int'(issue_pool_rd_addr) < NumRecords;
  assign tile_addr = tbl_commit ? PoolAddrW'(regs_all_tbl.entry) : PoolAddrW'(issue_pool_rd_addr);

  always_comb begin
    tile_wr_word = '0;
    for (int k = 0; k < GraphRecWords; k++) begin
      tile_wr_word[k] = entry_word[k];
    end
  end

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    lbv_ram_1rw #(
        .Depth(NumRecords),
        .Width(TileWords * StoredW)
    ) u_tile (
        .clk    (clk),
        .en     (tbl_commit || (issue_pool_rd_en && read_in_range)),
        .wr     (tbl_commit),
        .addr   (tile_addr),
        .wr_data(tile_wr_word[t*TileWords+:TileWords]),
        .rd_data(tile_rd_word[t*TileWords+:TileWords])
    );
  end

  assign pool_issue_rd_word = tile_rd_word[GraphRecWords-1:0];

  // GROUP-LAST COPY
  // Kept in flops so the sequencer knows a group's length before its records are read.
  logic [NumRecords-1:0] group_last_q;
  logic [GraphRecWords*32-1:0] entry_bits;

  always_comb begin
    for (int k = 0; k < GraphRecWords; k++) begin
      entry_bits[k*32+:32] = entry_word[k][31:0];
    end
  end

  // Table contents survive a reset like the records themselves.
  always_ff @(posedge clk) begin
    if (tbl_commit) begin
      group_last_q[PoolAddrW'(regs_all_tbl.entry)] <= entry_bits[GroupLastBit];
    end
  end

  assign pool_issue_gl = (int'(issue_pool_gl_addr) < NumRecords)
                         && group_last_q[PoolAddrW'(issue_pool_gl_addr)];

endmodule
