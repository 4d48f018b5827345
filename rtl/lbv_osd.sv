// Post-processor solver: the column table, the gathered rows and their elimination over GF(2).
module lbv_osd
  import lbv_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             ctl_osd_clear,
    // index walks
    input  logic                             vnu_osd_col_valid,
    input  osd_col_t                         vnu_osd_col,
    output logic     [          OsdColW:0]   osd_vnu_col_count,
    // gather
    input  logic                             ctl_osd_gather,
    input  logic     [    OsdRowPorts-1:0]   rows_osd_valid,
    input  osd_row_t [    OsdRowPorts-1:0]   rows_osd_row,
    output logic                             osd_ctl_row_overflow,
    // solve
    input  logic                             ctl_osd_solve,
    output logic                             osd_ctl_solve_done,
    output logic                             osd_ctl_consistent,
    // flip list
    input  logic                             ctl_osd_flip,
    output logic                             osd_vnu_flip_valid,
    output osd_col_t                         osd_vnu_flip,
    output logic                             osd_ctl_flip_done
);

  localparam int unsigned Banks = OsdRowPorts;  // row slot mod 16
  localparam int unsigned SlotBankW = $clog2(Banks);
  localparam int unsigned PortCountW = $clog2(OsdRowPorts + 1);
  localparam int unsigned RowCountW = OsdRowW + 1;

  typedef enum logic [2:0] {
    SolveIdle,
    SolveOrder,
    SolveSelect,
    SolveFetch,
    SolveEliminate,
    SolveCheck,
    FlipScan,
    FlipStream
  } solve_state_e;

  function automatic logic [OsdRows-1:0] lowest_row(input logic [OsdRows-1:0] rows);
    logic [OsdRows-1:0] seen;
    seen = rows;
    for (int s = 1; s < int'(OsdRows); s *= 2) begin
      seen |= seen << s;
    end
    return rows & ~(seen << 1);
  endfunction

  function automatic logic [OsdCols-1:0] lowest_col(input logic [OsdCols-1:0] cols);
    logic [OsdCols-1:0] seen;
    seen = cols;
    for (int s = 1; s < int'(OsdCols); s *= 2) begin
      seen |= seen << s;
    end
    return cols & ~(seen << 1);
  endfunction

  solve_state_e state_q;

  // COLUMN TABLE
  // An appended column is registered first and written with its rank a cycle later. The count
  // moves at once, so a solve pulse right after the last column still sees it.
  logic [OsdColW:0] col_count_q;
  logic append_q;
  logic [OsdColW-1:0] append_index_q;
  osd_col_t append_col_q;
  osd_col_t [OsdCols-1:0] table_q;
  logic [OsdCols-1:0][OsdColW-1:0] rank_q;  // place in ascending (rel, index)
  logic col_accept;

  assign col_accept = vnu_osd_col_valid && !col_count_q[OsdColW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_count_q <= '0;
      append_q    <= 1'b0;
    end else if (ctl_osd_clear) begin
      col_count_q <= '0;
      append_q    <= 1'b0;
    end else begin
      append_q <= col_accept;
      if (col_accept) begin
        col_count_q <= col_count_q + 1'b1;
      end
    end
  end

  logic [OsdCols-1:0] older_q;  // columns before the appended one

  always_ff @(posedge clk) begin
    if (col_accept) begin
      append_index_q <= col_count_q[OsdColW-1:0];
      append_col_q   <= vnu_osd_col;
      for (int j = 0; j < OsdCols; j++) begin
        older_q[j] <= (OsdColW + 1)'(j) < col_count_q;
      end
    end
  end

  // RANK OF THE APPENDED COLUMN
  // The new column has the highest index, so it loses every tie and moves only the older
  // columns of a higher reliability up by one. The comparisons are registered with the table
  // write and summed in the next cycle, and a solve waits until the last rank is written.
  logic [OsdCols-1:0] col_older;
  logic [OsdCols-1:0] col_above;
  logic [OsdColW-1:0] append_rank;
  logic [OsdCols-1:0] above_q;
  logic [OsdCols-1:0] below_q;  // older columns ranked before the appended one
  logic [OsdColW-1:0] rank_index_q;
  logic rank_pending_q;
  logic rank_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_pending_q <= 1'b0;
    end else begin
      rank_pending_q <= append_q && !ctl_osd_clear;
    end
  end

  assign rank_busy = append_q || rank_pending_q;

  localparam int unsigned RankLevels = OsdColW;
  logic [RankLevels:0][OsdCols-1:0][OsdColW:0] rank_sum;  // adder tree, level by level

  always_comb begin
    rank_sum = '0;
    for (int j = 0; j < OsdCols; j++) begin
      col_older[j] = older_q[j];
      col_above[j] = col_older[j] && (table_q[j].rel > append_col_q.rel);
      rank_sum[0][j] = (OsdColW + 1)'(below_q[j]);
    end
    for (int level = 0; level < RankLevels; level++) begin
      for (int j = 0; j < (OsdCols >> (level + 1)); j++) begin
        rank_sum[level+1][j] = rank_sum[level][2*j] + rank_sum[level][2*j+1];
      end
    end
    append_rank = rank_sum[RankLevels][0][OsdColW-1:0];  // at most 127 older columns
  end

  always_ff @(posedge clk) begin
    if (append_q) begin
      for (int j = 0; j < OsdCols; j++) begin
        if (OsdColW'(j) == append_index_q) table_q[j] <= append_col_q;
      end
      above_q      <= col_above;
      below_q      <= col_older & ~col_above;
      rank_index_q <= append_index_q;
    end
    if (rank_pending_q) begin
      for (int j = 0; j < OsdCols; j++) begin
        if (OsdColW'(j) == rank_index_q) begin
          rank_q[j] <= append_rank;
        end else if (above_q[j]) begin
          rank_q[j] <= rank_q[j] + 1'b1;
        end
      end
    end
  end

  logic [OsdCols-1:0] col_live;

  always_comb begin
    for (int j = 0; j < OsdCols; j++) begin
      col_live[j] = (OsdColW + 1)'(j) < col_count_q;
    end
  end

  // ROW COMPACTION
  // Valid port i goes to slot count + (valid ports below i). The 16 slots of a cycle fall in
  // 16 different banks (slot mod 16), so every bank takes at most one port.
  logic [RowCountW-1:0] row_count_q;
  logic row_overflow_q;
  logic [RowCountW-1:0] row_base;
  logic [OsdRowPorts-1:0][SlotBankW-1:0] port_offset;
  logic [PortCountW-1:0] rows_in;
  logic [Banks-1:0][OsdRowPorts-1:0] bank_port;
  osd_row_t [Banks-1:0] bank_row;
  logic [Banks-1:0][SlotBankW-1:0] bank_offset;
  logic [Banks-1:0][RowCountW-1:0] bank_slot;
  logic [Banks-1:0] bank_write;
  logic [RowCountW:0] row_total;

  // Rows never arrive with a gather pulse, so the slots count from the register alone
  // and the control's pulse stays off the wide write path.
  assign row_base = row_count_q;

  // The prefix counts take four adder levels. Each bank compares them with its own offset,
  // which comes from the count register, so no adder follows them.
  logic [SlotBankW:0][OsdRowPorts-1:0][PortCountW-1:0] port_count;  // inclusive, by level

  always_comb begin
    port_count = '0;
    for (int i = 0; i < OsdRowPorts; i++) begin
      port_count[0][i] = PortCountW'(rows_osd_valid[i]);
    end
    for (int level = 0; level < SlotBankW; level++) begin
      for (int i = 0; i < OsdRowPorts; i++) begin
        port_count[level+1][i] = port_count[level][i];
        if (i >= (1 << level)) begin
          port_count[level+1][i] += port_count[level][i-(1<<level)];
        end
      end
    end
    for (int i = 0; i < OsdRowPorts; i++) begin
      port_offset[i] = (i == 0) ? '0 : port_count[SlotBankW][i-1][SlotBankW-1:0];
    end
    rows_in = port_count[SlotBankW][OsdRowPorts-1];
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_offset[b] = SlotBankW'(SlotBankW'(b) - row_base[SlotBankW-1:0]);
      bank_slot[b]   = row_base + RowCountW'(bank_offset[b]);
      bank_write[b]  = (PortCountW'(bank_offset[b]) < rows_in) && !bank_slot[b][OsdRowW];
      for (int i = 0; i < OsdRowPorts; i++) begin
        bank_port[b][i] = rows_osd_valid[i] && (port_offset[i] == bank_offset[b]);
      end
    end
  end

  // BANK DATA
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int c = 0; c < OsdCols; c++) begin
        logic [OsdRowPorts-1:0] port_bits;
        for (int i = 0; i < OsdRowPorts; i++) begin
          port_bits[i] = rows_osd_row[i].cols[c];
        end
        bank_row[b].cols[c] = |(bank_port[b] & port_bits);
      end
      begin
        logic [OsdRowPorts-1:0] port_resid;
        for (int i = 0; i < OsdRowPorts; i++) begin
          port_resid[i] = rows_osd_row[i].resid;
        end
        bank_row[b].resid = |(bank_port[b] & port_resid);
      end
    end
  end

  assign row_total = (RowCountW + 1)'(row_base) + (RowCountW + 1)'(rows_in);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_count_q    <= '0;
      row_overflow_q <= 1'b0;
    end else if (ctl_osd_clear || ctl_osd_gather) begin
      row_count_q    <= '0;
      row_overflow_q <= 1'b0;
    end else if (|rows_osd_valid) begin
      if (row_total > (RowCountW + 1)'(OsdRows)) begin
        row_count_q    <= RowCountW'(OsdRows);
        row_overflow_q <= 1'b1;
      end else begin
        row_count_q <= RowCountW'(row_total);
      end
    end
  end

  // Each bank's row is registered with its slot and written in the next cycle, so the port
  // select and the slot decode with its fan-out to the bank's rows take a cycle each. A solve
  // reads the matrix two cycles after its pulse at the earliest.
  osd_row_t [Banks-1:0] wr_row_q;
  logic [Banks-1:0][OsdRowW-SlotBankW-1:0] wr_slot_q;
  logic [Banks-1:0] wr_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= '0;
    end else begin
      wr_en_q <= bank_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      if (bank_write[b]) begin
        wr_row_q[b]  <= bank_row[b];
        wr_slot_q[b] <= bank_slot[b][OsdRowW-1:SlotBankW];
      end
    end
  end

  logic [OsdRows-1:0] row_live;
  logic [OsdRows-1:0] row_write;

  always_comb begin
    for (int r = 0; r < OsdRows; r++) begin
      row_live[r]  = RowCountW'(r) < row_count_q;
      row_write[r] = wr_en_q[r%Banks]
                     && (wr_slot_q[r%Banks] == (OsdRowW - SlotBankW)'(r / Banks));
    end
  end

  // ELIMINATION STEP
  // Three cycles a column: select the pivot (lowest candidate row), fetch the pivot row, and
  // XOR it into the other rows. The fetch cycle also reads the next column from the matrix as
  // it stands before this step's XOR, and the XOR cycle corrects those bits with the pivot row,
  // so the next select starts at once.
  osd_row_t [OsdRows-1:0] matrix_q;
  logic [OsdColW:0] look_q;  // rank of the column selected next
  logic [OsdColW:0] steps_left_q;
  logic [OsdCols-1:0] look_match;
  logic [OsdCols-1:0] next_col_q;  // one-hot
  logic [OsdCols-1:0] step_col_q;  // one-hot, also the column of the flip scan
  logic [OsdRows-1:0] col_bit_q;  // rows with a 1 in the step's column
  logic [OsdRows-1:0] fetch_q;  // next column before this step's XOR
  logic [OsdRows-1:0] pivot_q;  // one-hot
  logic pivot_found_q;
  osd_row_t pivot_row_q;
  logic [OsdRows-1:0] row_pivot_q;
  logic [OsdCols-1:0] col_pivot_q;
  logic [OsdRows-1:0] row_xor;
  logic [OsdRows-1:0] candidates;
  logic [OsdRows-1:0] fetch_bits;
  osd_row_t pivot_row;
  logic pivot_next_bit;
  logic [OsdRows-1:0] row_resid;

  always_comb begin
    for (int j = 0; j < OsdCols; j++) begin
      look_match[j] = col_live[j] && ((OsdColW + 1)'(rank_q[j]) == look_q);
    end
  end

  always_comb begin
    for (int r = 0; r < OsdRows; r++) begin
      fetch_bits[r] = row_live[r] && (|(matrix_q[r].cols & next_col_q));
    end
  end

  always_comb begin
    for (int r = 0; r < OsdRows; r++) begin
      row_resid[r] = matrix_q[r].resid;
    end
  end

  assign candidates = col_bit_q & ~row_pivot_q;

  always_comb begin
    for (int c = 0; c < OsdCols; c++) begin
      logic [OsdRows-1:0] row_bits;
      for (int r = 0; r < OsdRows; r++) begin
        row_bits[r] = matrix_q[r].cols[c];
      end
      pivot_row.cols[c] = |(pivot_q & row_bits);
    end
    pivot_row.resid = |(pivot_q & row_resid);
  end

  assign pivot_next_bit = |(pivot_row_q.cols & next_col_q);
  assign row_xor = (state_q == SolveEliminate && pivot_found_q) ? (col_bit_q & ~pivot_q) : '0;

  always_ff @(posedge clk) begin
    for (int r = 0; r < OsdRows; r++) begin
      if (row_write[r]) begin
        matrix_q[r] <= wr_row_q[r%Banks];
      end else if (row_xor[r]) begin
        matrix_q[r] <= matrix_q[r] ^ pivot_row_q;
      end
    end
  end

  // FLIP LIST
  // A pivot column is left with a single 1, in its pivot row, so its flip is the OR of its
  // column with the residuals. The scan reads one column a cycle through the fetch path.
  logic [OsdCols-1:0] flip_vec_q;
  logic [OsdCols-1:0] flip_pending;
  logic [OsdCols-1:0] flip_next;
  osd_col_t flip_col;
  logic scan_hit;

  assign scan_hit = |(fetch_q & row_resid);
  assign flip_pending = flip_vec_q & col_pivot_q;
  assign flip_next = lowest_col(flip_pending);

  always_comb begin
    for (int k = 0; k < $bits(osd_col_t); k++) begin
      logic [OsdCols-1:0] col_bits;
      for (int j = 0; j < OsdCols; j++) begin
        col_bits[j] = table_q[j][k];
      end
      flip_col[k] = |(flip_next & col_bits);
    end
  end

  // SEQUENCE
  logic solve_done_q;
  logic consistent_q;
  logic flip_valid_q;
  osd_col_t flip_col_q;
  logic flip_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SolveIdle;
      solve_done_q <= 1'b0;
      consistent_q <= 1'b0;
      flip_valid_q <= 1'b0;
      flip_done_q  <= 1'b0;
    end else begin
      solve_done_q <= 1'b0;
      flip_valid_q <= 1'b0;
      flip_done_q  <= 1'b0;
      if (ctl_osd_clear) begin
        state_q      <= SolveIdle;
        consistent_q <= 1'b0;
      end else begin
        case (state_q)
          SolveIdle: begin
            if (ctl_osd_solve) begin
              state_q <= SolveOrder;
            end else if (ctl_osd_flip) begin
              state_q <= FlipScan;
            end
          end
          SolveOrder:  if (!rank_busy) state_q <= SolveFetch;
          SolveSelect: state_q <= SolveFetch;
          SolveFetch:  state_q <= SolveEliminate;
          SolveEliminate: begin
            state_q <= (steps_left_q == '0) ? SolveCheck : SolveSelect;
          end
          SolveCheck: begin
            state_q      <= SolveIdle;
            solve_done_q <= 1'b1;
            consistent_q <= !(|(row_live & ~row_pivot_q & row_resid));
          end
          FlipScan: begin
            if (steps_left_q == '0) begin
              state_q <= FlipStream;
            end
          end
          FlipStream: begin
            if (|flip_pending) begin
              flip_valid_q <= 1'b1;
            end else begin
              state_q     <= SolveIdle;
              flip_done_q <= 1'b1;
            end
          end
          default: state_q <= SolveIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      SolveIdle: begin
        look_q       <= '0;
        steps_left_q <= col_count_q;
        next_col_q   <= OsdCols'(1);
        step_col_q   <= '0;
        flip_vec_q   <= '0;
      end
      SolveOrder: begin
        if (!rank_busy) begin
          next_col_q <= look_match;
          look_q     <= look_q + 1'b1;
        end
        pivot_q       <= '0;
        pivot_found_q <= 1'b0;
        row_pivot_q   <= '0;
        col_pivot_q   <= '0;
      end
      SolveSelect: begin
        pivot_q       <= lowest_row(candidates);
        pivot_found_q <= |candidates;
      end
      SolveFetch: begin
        pivot_row_q <= pivot_row;
        fetch_q     <= fetch_bits;
        row_pivot_q <= row_pivot_q | pivot_q;
        if (pivot_found_q) begin
          col_pivot_q <= col_pivot_q | step_col_q;
        end
      end
      SolveEliminate: begin
        col_bit_q    <= fetch_q ^ (row_xor & {OsdRows{pivot_next_bit}});
        step_col_q   <= next_col_q;
        next_col_q   <= look_match;
        look_q       <= look_q + 1'b1;
        steps_left_q <= steps_left_q - 1'b1;
      end
      FlipScan: begin
        fetch_q      <= fetch_bits;
        step_col_q   <= next_col_q;
        next_col_q   <= next_col_q << 1;
        flip_vec_q   <= flip_vec_q | (scan_hit ? step_col_q : '0);
        steps_left_q <= steps_left_q - 1'b1;
      end
      FlipStream: begin
        flip_vec_q <= flip_vec_q & ~flip_next;
        flip_col_q <= flip_col;
      end
      default: ;
    endcase
  end

  assign osd_vnu_col_count    = col_count_q;
  assign osd_ctl_row_overflow = row_overflow_q;
  assign osd_ctl_solve_done   = solve_done_q;
  assign osd_ctl_consistent   = consistent_q;
  assign osd_vnu_flip_valid   = flip_valid_q;
  assign osd_vnu_flip         = flip_col_q;
  assign osd_ctl_flip_done    = flip_done_q;

endmodule
