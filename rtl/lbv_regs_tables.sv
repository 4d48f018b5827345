// Table window, table bus, table banks, write refusals, parity error capture and template directory.
module lbv_regs_tables
  import lbv_pkg::*;
#(
    parameter  int unsigned NumCtx   = 8,
    localparam int unsigned RegAddrW = 14
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // the DMA ready is gated by the reset itself
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // register writes
    input logic                reg_wr_valid,
    input logic [RegAddrW-1:0] reg_wr_addr,
    input logic [        31:0] reg_wr_data,

    // register read values
    output logic [31:0] tbl_sel_value,
    output logic [31:0] tbl_entry_value,
    output logic [31:0] tbl_word_value,
    output logic [31:0] tbl_err_value,

    // contexts
    input  logic [NumCtx-1:0] ctx_enable,
    output logic [NumCtx-1:0] regs_ing_tbl_bank,

    // windows holding a bank
    input logic ing_regs_form_valid,
    input logic ing_regs_form_bank,
    input logic sch_regs_win_done_valid,
    input logic sch_regs_win_done_bank,

    // structural update
    input  logic ctrl_struct_update,
    output logic regs_sch_struct_req,
    input  logic sch_regs_struct_grant,
    output logic struct_grant,

    // descriptor queue
    input  logic              dq_tbl_load_active,
    input  logic              dq_tbl_struct_load,
    input  logic              dq_tbl_swap_valid,
    input  logic              dq_tbl_swap_bank,
    input  logic [MaxCtx-1:0] dq_tbl_swap_mask,
    output logic [       1:0] tbl_dq_bank_in_use,

    // DMA table words
    input  logic    dma_tbl_valid,
    output logic    dma_tbl_ready,
    input  tbl_wr_t dma_tbl,

    // table bus and template directory
    output logic                         regs_all_tbl_valid,
    output tbl_wr_t                      regs_all_tbl,
    output tmpl_dir_t [MaxTemplates-1:0] regs_all_tmpl,
    output logic                         tbl_refused,

    // parity errors, in capture order engine, commit, prior generator
    input  logic           eng_parity_valid,
    input  tbl_id_e        eng_parity_table,
    input  logic    [15:0] eng_parity_entry,
    input  logic           cmt_parity_valid,
    input  logic    [ 1:0] cmt_parity_count,
    input  tbl_id_e        cmt_parity_table,
    input  logic    [15:0] cmt_parity_entry,
    input  logic           pg_parity_valid,
    input  logic    [ 2:0] pg_parity_count,
    input  tbl_id_e        pg_parity_table,
    input  logic    [15:0] pg_parity_entry,
    output logic           parity_error
);

  localparam logic [RegAddrW-1:0] AddrTblSel = 14'h008;
  localparam logic [RegAddrW-1:0] AddrTblEntry = 14'h009;
  localparam logic [RegAddrW-1:0] AddrTblWord = 14'h00A;
  localparam logic [RegAddrW-1:0] AddrTblData = 14'h00B;
  localparam logic [RegAddrW-1:0] AddrTblErr = 14'h00C;

  // Windows in flight per bank: at most 128 rounds wait per context, each at least one window.
  localparam int unsigned HoldW = 11;

  function automatic logic [6:0] table_words(input logic [4:0] table_id);
    case (table_id)
      TblGraph:                                                          return 7'(GraphRecWords);
      TblTmplDir:                                                        return 7'd2;
      TblMech:                                                           return 7'd2;
      TblLeg:                                                            return 7'd33;
      TblColCmt, TblObs, TblBnd, TblSched, TblSchedDir, TblPwl, TblHeat: return 7'd1;
      default:                                                           return 7'd0;
    endcase
  endfunction

  // TABLE BANKS
  logic [NumCtx-1:0]            bank_sel_q;
  logic [       1:0][HoldW-1:0] hold_q;
  logic [       1:0]            bank_selected;
  logic [       1:0]            write_bank_in_use;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_sel_q[c] <= 1'b0;
      end else if (dq_tbl_swap_valid && dq_tbl_swap_mask[c]) begin
        bank_sel_q[c] <= dq_tbl_swap_bank;
      end
    end
  end : g_ctx_bank

  for (genvar b = 0; b < 2; b++) begin : g_hold
    logic form;
    logic done;

    assign form = ing_regs_form_valid && (ing_regs_form_bank == 1'(b));
    assign done = sch_regs_win_done_valid && (sch_regs_win_done_bank == 1'(b));
    assign bank_selected[b] = |(ctx_enable & (b == 0 ? ~bank_sel_q : bank_sel_q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[b] <= '0;
      end else if (form != done) begin
        hold_q[b] <= form ? hold_q[b] + 1'b1 : hold_q[b] - 1'b1;
      end
    end

    // A load is checked in the cycle it starts, so a window released in that cycle no longer
    // holds the bank. A window write is decided a cycle after its handshake, and a last beat
    // taken with that handshake is released in the decision's cycle, so its window still counts.
    assign tbl_dq_bank_in_use[b] = bank_selected[b] || (hold_q[b] != HoldW'(done));
    assign write_bank_in_use[b]  = bank_selected[b] || (hold_q[b] != '0);
  end : g_hold

  assign regs_ing_tbl_bank = bank_sel_q;

  // STRUCTURAL UPDATE
  // The request stays up while a structural load runs, so the grant outlives a cleared CTRL bit.
  assign regs_sch_struct_req = ctrl_struct_update || dq_tbl_struct_load;
  assign struct_grant = regs_sch_struct_req && sch_regs_struct_grant;

  // TABLE WINDOW
  logic    [ 4:0] sel_table_q;
  logic           sel_bank_q;
  logic    [15:0] entry_q;
  logic    [ 6:0] word_q;
  logic           staged_refused_q;  // a word of the entry being staged was dropped
  logic    [ 6:0] words;
  logic           sel_write;
  logic           entry_write;
  logic           word_write;
  logic           data_write;
  logic           advance;
  logic           last;
  logic           banked;
  logic           refuse;
  logic           take;
  logic           dma_take;
  logic           bus_valid_q;
  tbl_wr_t        bus_q;

  assign sel_write = reg_wr_valid && (reg_wr_addr == AddrTblSel);
  assign entry_write = reg_wr_valid && (reg_wr_addr == AddrTblEntry);
  assign word_write = reg_wr_valid && (reg_wr_addr == AddrTblWord);
  assign data_write = reg_wr_valid && (reg_wr_addr == AddrTblData);

  // Unknown tables and word indices past the entry are dropped, and the window does not move.
  assign words = table_words(sel_table_q);
  assign advance = data_write && (word_q < words);
  assign last = (word_q == words - 7'd1);
  assign banked = (sel_table_q >= TblLeg);

  // A refused word also drops the later words of its entry, which would store it half written.
  always_comb begin
    refuse = dq_tbl_load_active;
    if (banked && write_bank_in_use[sel_bank_q]) begin
      refuse = 1'b1;
    end
    if (!banked && !struct_grant) begin
      refuse = 1'b1;
    end
    if (staged_refused_q && (word_q != '0)) begin
      refuse = 1'b1;
    end
  end

  assign take = advance && !refuse;
  assign tbl_refused = advance && refuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_table_q <= '0;
      sel_bank_q  <= 1'b0;
    end else if (sel_write) begin
      sel_table_q <= reg_wr_data[4:0];
      sel_bank_q  <= reg_wr_data[8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (entry_write || (advance && last)) begin
      entry_q <= entry_write ? reg_wr_data[15:0] : entry_q + 16'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (word_write || advance) begin
      word_q <= word_write ? reg_wr_data[6:0] : (last ? 7'd0 : word_q + 7'd1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_refused_q <= 1'b0;
    end else if (sel_write || entry_write || advance) begin
      staged_refused_q <= advance && refuse && !last;
    end
  end

  // TABLE BUS
  // The DMA owns the bus for a whole load, and every window write is refused meanwhile.
  assign dma_tbl_ready = rst_n && dq_tbl_load_active;
  assign dma_take = dma_tbl_valid && dma_tbl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid_q <= 1'b0;
    end else if (take || dma_take || bus_valid_q) begin
      bus_valid_q <= take || dma_take;
    end
  end

  // A window write fills lane 0 only. The data word is taken whole, as a table word has no
  // partial writes.
  tbl_lane_t window_lane;

  assign window_lane = '{
          entry: entry_q,
          word: word_q,
          last: last,
          data: reg_wr_data,
          parity: even_parity(reg_wr_data)
      };

  always_ff @(posedge clk) begin
    if (dma_take) begin
      bus_q <= dma_tbl;
    end else if (take) begin
      bus_q <= '{
          table_id: tbl_id_e'(sel_table_q),
          bank: sel_bank_q,
          valid: TblLanes'(1),
          lane: ($bits(tbl_lane_t) * TblLanes)'(window_lane)
      };
    end
  end

  assign regs_all_tbl_valid = bus_valid_q;
  assign regs_all_tbl = bus_q;

  assign tbl_sel_value = {23'd0, sel_bank_q, 3'd0, sel_table_q};
  assign tbl_entry_value = {16'd0, entry_q};
  assign tbl_word_value = {25'd0, word_q};

  // TEMPLATE DIRECTORY
  // A write can hold two whole entries. An entry that ends in lane k takes its low word from lane
  // k-1 when that lane holds it, and from the word kept from an earlier write otherwise.
  logic      [            31:0]       tmpl_low_q;
  logic      [    TblLanes-1:0]       tmpl_lane;
  logic      [    TblLanes-1:0]       tmpl_low_lane;
  logic      [    TblLanes-1:0][31:0] tmpl_low;
  logic                               tmpl_low_take;
  logic      [            31:0]       tmpl_low_next;
  tmpl_dir_t [MaxTemplates-1:0]       tmpl_q;

  always_comb begin
    tmpl_low_take = 1'b0;
    tmpl_low_next = tmpl_low_q;
    for (int j = 0; j < TblLanes; j++) begin
      tmpl_lane[j] = bus_valid_q && bus_q.valid[j] && (bus_q.table_id == TblTmplDir) &&
          (bus_q.lane[j].entry < 16'(MaxTemplates));
      tmpl_low_lane[j] = tmpl_lane[j] && (bus_q.lane[j].word == 7'd0);
      if (tmpl_low_lane[j]) begin
        tmpl_low_take = 1'b1;
        tmpl_low_next = bus_q.lane[j].data;
      end
    end
  end

  always_comb begin
    tmpl_low[0] = tmpl_low_q;
    for (int j = 1; j < TblLanes; j++) begin
      tmpl_low[j] = tmpl_low_lane[j-1] ? bus_q.lane[j-1].data : tmpl_low_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tmpl_low_take) begin
      tmpl_low_q <= tmpl_low_next;
    end
  end

  for (genvar t = 0; t < MaxTemplates; t++) begin : g_tmpl
    logic      store;
    tmpl_dir_t store_entry;

    always_comb begin
      store = 1'b0;
      store_entry = '0;
      for (int j = 0; j < TblLanes; j++) begin
        if (tmpl_lane[j] && bus_q.lane[j].last && (bus_q.lane[j].entry[TmplW-1:0] == TmplW'(t))) begin
          store = 1'b1;
          store_entry = tmpl_dir_t'({bus_q.lane[j].data, tmpl_low[j]});
        end
      end
    end

    // Table contents survive a reset, like every other table.
    always_ff @(posedge clk) begin
      if (store) begin
        tmpl_q[t] <= store_entry;
      end
    end
  end : g_tmpl

  assign regs_all_tmpl = tmpl_q;

  // TABLE PARITY ERRORS
  logic [ 4:0] err_table_q;
  logic [ 7:0] err_count_q;
  logic [15:0] err_entry_q;
  logic [ 3:0] err_new;
  logic [ 8:0] err_sum;
  logic        err_clear;
  logic        err_first;
  logic [ 4:0] first_table;
  logic [15:0] first_entry;
  logic [ 3:0] held_new_q;
  logic [ 4:0] held_table_q;
  logic [15:0] held_entry_q;
  logic        held_first;

  assign err_new = 4'(eng_parity_valid) + (cmt_parity_valid ? 4'(cmt_parity_count) : 4'd0) +
      (pg_parity_valid ? 4'(pg_parity_count) : 4'd0);
  assign err_clear = reg_wr_valid && (reg_wr_addr == AddrTblErr);
  assign err_sum = (err_clear ? 9'(held_new_q) : {1'b0, err_count_q}) + 9'(err_new);
  assign held_first = err_clear && (held_new_q != '0);
  assign err_first = (err_new != '0) && (err_clear ? (held_new_q == '0) : (err_count_q == '0));

  always_comb begin
    if (eng_parity_valid) begin
      first_table = eng_parity_table;
      first_entry = eng_parity_entry;
    end else if (cmt_parity_valid) begin
      first_table = cmt_parity_table;
      first_entry = cmt_parity_entry;
    end else begin
      first_table = pg_parity_table;
      first_entry = pg_parity_entry;
    end
  end

  // A write is applied the cycle after its handshake, so the report of the handshake cycle is
  // held and recorded again after the clear, ahead of the report of the apply cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_new_q <= '0;
    end else begin
      held_new_q <= err_new;
    end
  end

  always_ff @(posedge clk) begin
    held_table_q <= first_table;
    held_entry_q <= first_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count_q <= '0;
    end else if (err_clear || (err_new != '0)) begin
      err_count_q <= err_sum[8] ? 8'hFF : err_sum[7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_table_q <= '0;
      err_entry_q <= '0;
    end else if (err_first || err_clear) begin
      err_table_q <= held_first ? held_table_q : (err_first ? first_table : 5'd0);
      err_entry_q <= held_first ? held_entry_q : (err_first ? first_entry : 16'd0);
    end
  end

  assign tbl_err_value = {err_entry_q, err_count_q, 3'd0, err_table_q};
  assign parity_error  = (err_new != '0);

endmodule
