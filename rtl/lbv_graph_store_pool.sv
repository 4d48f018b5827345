// Graph record pool: stages table 0 entries from the table bus and stores them whole.
module lbv_graph_store_pool
  import lbv_pkg::*;
#(
    parameter  int unsigned NumRecords = 768,
    localparam int unsigned StoredW    = 33    // data and parity
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     regs_all_tbl_valid,
    input  tbl_wr_t                                  regs_all_tbl,
    // record read, data one cycle later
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

  // TABLE BUS
  // The lanes are decoded from the incoming bus and the results are registered with it, so that
  // the record RAM enable and address start at flops. An entry reaches the pool one cycle after
  // its last word, as before.
  /* verilator lint_off UNUSEDSIGNAL */  // only the lane words and data are used past the decode
  tbl_wr_t                                  tbl_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGING
  // Words are staged in order and the entry goes to the pool whole with its last word, so an
  // entry that is restarted or abandoned never reaches the records that issue reads. An entry is
  // longer than a write, so at most one lane ends an entry, and the lanes after it already stage
  // the next entry. The ending entry takes its words from the lanes up to the ending one and from
  // the stage otherwise.
  logic    [GraphRecWords-1:0][StoredW-1:0] stage_q;
  logic    [GraphRecWords-1:0][StoredW-1:0] entry_word;
  logic    [     TblLanes-1:0]              bus_graph;
  logic    [     TblLanes-1:0]              bus_end;
  logic    [     TblLanes-1:0]              bus_ending;
  logic                                     bus_commit;
  logic    [    PoolAddrW-1:0]              bus_entry;
  logic    [     TblLanes-1:0]              tbl_graph_q;
  logic    [     TblLanes-1:0]              tbl_ending_q;  // lane holds a word of the ending entry
  logic                                     tbl_commit_q;
  logic    [    PoolAddrW-1:0]              tbl_entry_q;

  always_comb begin
    bus_commit = 1'b0;
    bus_entry  = '0;
    for (int j = 0; j < TblLanes; j++) begin
      bus_graph[j] = regs_all_tbl_valid && regs_all_tbl.valid[j] &&
          (regs_all_tbl.table_id == TblGraph) && (int'(regs_all_tbl.lane[j].word) < GraphRecWords);
      bus_end[j] = bus_graph[j] && regs_all_tbl.lane[j].last
                   && (int'(regs_all_tbl.lane[j].entry) < NumRecords);
      if (bus_end[j]) begin
        bus_commit = 1'b1;
        bus_entry  = PoolAddrW'(regs_all_tbl.lane[j].entry);
      end
    end
    for (int j = 0; j < TblLanes; j++) begin
      bus_ending[j] = bus_graph[j] && ((bus_end >> j) != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_graph_q  <= '0;
      tbl_ending_q <= '0;
      tbl_commit_q <= 1'b0;
    end else begin
      tbl_graph_q  <= bus_graph;
      tbl_ending_q <= bus_ending;
      tbl_commit_q <= bus_commit;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_all_tbl_valid) begin
      tbl_q <= regs_all_tbl;
    end
    if (bus_commit) begin
      tbl_entry_q <= bus_entry;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < GraphRecWords; k++) begin
      for (int j = 0; j < TblLanes; j++) begin
        if (tbl_graph_q[j] && (int'(tbl_q.lane[j].word) == k)) begin
          stage_q[k] <= {tbl_q.lane[j].parity, tbl_q.lane[j].data};
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < GraphRecWords; k++) begin
      entry_word[k] = stage_q[k];
      for (int j = 0; j < TblLanes; j++) begin
        if (tbl_ending_q[j] && (int'(tbl_q.lane[j].word) == k)) begin
          entry_word[k] = {tbl_q.lane[j].parity, tbl_q.lane[j].data};
        end
      end
    end
  end

  // RECORD TILES
  // A committing entry takes the single port for its cycle, and issue fetches nothing then.
  logic [PoolAddrW-1:0] tile_addr;
  logic [NumTiles*TileWords-1:0][StoredW-1:0] tile_wr_word;
  logic [NumTiles*TileWords-1:0][StoredW-1:0] tile_rd_word;

  logic read_in_range;

  assign read_in_range = int'(issue_pool_rd_addr) < NumRecords;
  assign tile_addr = tbl_commit_q ? tbl_entry_q : PoolAddrW'(issue_pool_rd_addr);

  always_comb begin
    tile_wr_word = '0;
    for (int k = 0; k < GraphRecWords; k++) begin
      tile_wr_word[k] = entry_word[k];
    end
  end

  // One array of whole records, so that the RAM words are filled across the tile boundaries
  lbv_ram_1rw #(
      .Depth(NumRecords),
      .Width(NumTiles * TileWords * StoredW)
  ) u_records (
      .clk    (clk),
      .en     (tbl_commit_q || (issue_pool_rd_en && read_in_range)),
      .wr     (tbl_commit_q),
      .addr   (tile_addr),
      .wr_data(tile_wr_word),
      .rd_data(tile_rd_word)
  );

  assign pool_issue_rd_word = tile_rd_word[GraphRecWords-1:0];

  // GROUP-LAST COPY
  // Kept in flops so the sequencer knows a group's length before its records are read. The
  // copy is written a cycle after the record, because the lane select and the entry decode do
  // not fit in one cycle before its write enables. Records are written only while no window
  // reads them, so the copy is never read in that cycle.
  logic [NumRecords-1:0] group_last_q;
  logic [GraphRecWords*32-1:0] entry_bits;
  logic gl_commit_q;
  logic [PoolAddrW-1:0] gl_entry_q;
  logic gl_bit_q;

  always_comb begin
    for (int k = 0; k < GraphRecWords; k++) begin
      entry_bits[k*32+:32] = entry_word[k][31:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gl_commit_q <= 1'b0;
    end else begin
      gl_commit_q <= tbl_commit_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_commit_q) begin
      gl_entry_q <= tbl_entry_q;
      gl_bit_q   <= entry_bits[GroupLastBit];
    end
  end

  // Table contents survive a reset like the records themselves.
  always_ff @(posedge clk) begin
    if (gl_commit_q) begin
      group_last_q[gl_entry_q] <= gl_bit_q;
    end
  end

  assign pool_issue_gl = (int'(issue_pool_gl_addr) < NumRecords)
                         && group_last_q[PoolAddrW'(issue_pool_gl_addr)];

endmodule
