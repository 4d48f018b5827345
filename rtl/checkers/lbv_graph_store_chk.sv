// Assertions on the graph store: load and ring handshakes, issue groups, leg ends, record FIFO.
/* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as their disable
module lbv_graph_store_chk
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160,
    parameter int unsigned CsWords   = 512,
    parameter int unsigned FifoDepth = 6,
    localparam int unsigned LookupW = 2 + NumBanks * $bits(bank_addr_t)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 sch_eng_load_valid,
    input logic                                 sch_eng_load_ready,
    input job_t                                 sch_eng_load_job,
    input logic                                 sch_eng_load_buf,
    input logic                                 eng_sch_loaded,
    input logic                                 eng_ing_rd_valid,
    input logic                                 eng_ing_rd_ready,
    input logic       [               CtxW-1:0] eng_ing_rd_ctx,
    input logic       [          RingAddrW-1:0] eng_ing_rd_addr,
    input logic                                 ing_eng_rd_valid,
    input logic                                 load_busy,
    input logic                                 sch_eng_load_hold,
    input logic                                 load_in_head,
    input logic                                 eng_gs_buf,
    input logic       [                    1:0] gs_eng_filled,
    input logic       [                    1:0] gs_eng_cancelled,
    input logic                                 eng_gs_leg_start,
    input logic                                 gs_eng_leg_done,
    input logic       [              IterW-1:0] gs_eng_iterations,
    input logic                                 gs_eng_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the Benes control is not checked here
    input issue_rec_t                           gs_eng_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 conv_gs_stop,
    input logic                                 issue_running,
    input logic                                 issue_second,
    input logic                                 issue_pop,
    input logic                                 issue_push,
    input logic                                 issue_head_error,
    input logic       [$clog2(FifoDepth+1)-1:0] issue_count,
    input logic       [  $clog2(FifoDepth)-1:0] issue_wr_ptr,
    input logic       [  $clog2(FifoDepth)-1:0] issue_rd_ptr,
    input logic       [  $clog2(FifoDepth)-1:0] issue_rd_ptr_next,
    input logic       [  $clog2(FifoDepth)-1:0] issue_rd_ptr_after,
    input logic       [                    2:0][LookupW-1:0] issue_copy,
    input logic       [                    2:0][LookupW-1:0] issue_copy_entry,
    input logic                                 seq_fetch,
    input logic                                 pool_write,
    input logic       [               RecW-1:0] seq_record,
    input logic       [               RecW-1:0] seq_cursor,
    input logic                                 seq_round_ends,
    input logic                                 seq_cursor_last,
    input logic       [          RoundIdxW-1:0] seq_round,
    input logic       [          MaxRounds-1:0] seq_round_onehot,
    input logic       [          MaxRounds-1:0] seq_active,
    input logic       [          MaxRounds-1:0] seq_ahead
);

  // DETECTOR LOAD
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_eng_load_valid && !sch_eng_load_ready
      |=> sch_eng_load_valid && $stable(
      sch_eng_load_job
  ) && $stable(
      sch_eng_load_buf
  ))
  else $error("graph_store: load request changed while it waited");

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_ing_rd_valid && !eng_ing_rd_ready
      |=> eng_ing_rd_valid && $stable(
      eng_ing_rd_ctx
  ) && $stable(
      eng_ing_rd_addr
  ))
  else $error("graph_store: ring read changed while it waited");

  assert property (@(posedge clk) disable iff (!rst_n) ing_eng_rd_valid |-> load_busy)
  else $error("graph_store: ring data without a load");

  assert property (@(posedge clk) disable iff (!rst_n) eng_sch_loaded |=> !eng_sch_loaded)
  else $error("graph_store: loaded is not a pulse");

  // ISSUE
  // The records of a group leave in consecutive cycles.
  assert property (@(posedge clk) disable iff (!rst_n)
      gs_eng_issue_valid && !gs_eng_issue.flags.group_last |=> gs_eng_issue_valid)
  else $error("graph_store: group split");

  // No group starts after a cycle with the stop up.
  assert property (@(posedge clk) disable iff (!rst_n)
      conv_gs_stop && !issue_second |=> !gs_eng_issue_valid)
  else $error("graph_store: group issued after the stop");

  assert property (@(posedge clk) disable iff (!rst_n) issue_pop |-> !issue_head_error || issue_second)
  else $error("graph_store: group that breaks a graph rule issued");

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        gs_eng_issue_valid && gs_eng_issue.bank[b].valid
        |-> int'(gs_eng_issue.bank[b].word) < SlotWords)
    else $error("graph_store: bank %0d word beyond the slot words", b);
  end

  for (genvar k = 0; k < NumCnp; k++) begin : g_cnp
    for (genvar h = 0; h < 2; h++) begin : g_half
      assert property (@(posedge clk) disable iff (!rst_n)
          gs_eng_issue_valid && gs_eng_issue.cnp[k].seg[h].valid
          |-> int'(gs_eng_issue.cnp[k].seg[h].slot) < CsWords)
      else $error("graph_store: processor %0d half %0d check-state word beyond capacity", k, h);
    end
  end

  // LEG
  assert property (@(posedge clk) disable iff (!rst_n) gs_eng_leg_done |=> !gs_eng_leg_done)
  else $error("graph_store: leg done is not a pulse");

  assert property (@(posedge clk) disable iff (!rst_n)
      gs_eng_leg_done |-> !gs_eng_issue_valid && !issue_running)
  else $error("graph_store: issue after the leg ended");

  assert property (@(posedge clk) disable iff (!rst_n)
      !issue_running && !eng_gs_leg_start |=> !gs_eng_issue_valid)
  else $error("graph_store: issue outside a leg");

  assert property (@(posedge clk) disable iff (!rst_n)
      issue_running && !eng_gs_leg_start |=> gs_eng_iterations >= $past(
      gs_eng_iterations
  ))
  else $error("graph_store: iteration count went back");

  // RECORD FIFO
  assert property (@(posedge clk) disable iff (!rst_n) int'(issue_count) <= FifoDepth)
  else $error("graph_store: record FIFO overfilled");

  assert property (@(posedge clk) disable iff (!rst_n) issue_pop |-> issue_count != '0)
  else $error("graph_store: record FIFO read while empty");

  assert property (@(posedge clk) disable iff (!rst_n)
      issue_push && !issue_pop |-> int'(issue_count) < FifoDepth)
  else $error("graph_store: record FIFO written while full");

  // The pointers wrap at the FIFO depth, so the padded entries of the read select are never read.
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(issue_wr_ptr) < FifoDepth) && (int'(issue_rd_ptr) < FifoDepth) &&
      (int'(issue_rd_ptr_next) < FifoDepth) && (int'(issue_rd_ptr_after) < FifoDepth))
  else $error("graph_store: record FIFO pointer past the FIFO");

  // The registered copies of the head and the two entries after it match the FIFO wherever
  // the FIFO holds an entry.
  for (genvar k = 0; k < 3; k++) begin : g_copy
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(issue_count) > k |-> issue_copy[k] == issue_copy_entry[k])
    else $error("graph_store: lookup copy %0d differs from its FIFO entry", k);
  end

  // Records are written only while no leg runs, so a write never meets a fetch
  assert property (@(posedge clk) disable iff (!rst_n) pool_write |-> !seq_fetch)
  else $error("graph_store: a record write met a fetch");

  // SEQUENCER RECORD COPY
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fetch |-> (seq_record == seq_cursor) && (seq_round_ends == seq_cursor_last))
  else $error("graph_store: sequencer record differs from its round's cursor");

  // The one-hot round and the rounds ahead stand for compares with round_q.
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_round_onehot == (MaxRounds'(1) << seq_round))
  else $error("graph_store: sequencer one-hot round differs from its round");

  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fetch |-> seq_ahead == (seq_active & ~((MaxRounds'(2) << seq_round) - 1'b1)))
  else $error("graph_store: sequencer rounds ahead differ from the active rounds above");

  // The rounds that a carry reaches are read only once the carry is applied,
  // and a leg runs only on detectors that were read whole.
  assert property (@(posedge clk) disable iff (!rst_n)
                   eng_ing_rd_valid |-> !(load_in_head && sch_eng_load_hold))
  else $error("graph_store: head of a load read while its carry is owed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   eng_gs_leg_start |-> gs_eng_filled[eng_gs_buf] && !gs_eng_cancelled[eng_gs_buf])
  else $error("graph_store: leg started before its detectors were read");

endmodule

bind lbv_graph_store lbv_graph_store_chk #(
    .SlotWords(SlotWords),
    .CsWords  (CsWords)
) u_graph_store_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .sch_eng_load_valid(sch_eng_load_valid),
    .sch_eng_load_ready(sch_eng_load_ready),
    .sch_eng_load_job  (sch_eng_load_job),
    .sch_eng_load_buf  (sch_eng_load_buf),
    .eng_sch_loaded    (eng_sch_loaded),
    .eng_ing_rd_valid  (eng_ing_rd_valid),
    .eng_ing_rd_ready  (eng_ing_rd_ready),
    .eng_ing_rd_ctx    (eng_ing_rd_ctx),
    .eng_ing_rd_addr   (eng_ing_rd_addr),
    .ing_eng_rd_valid  (ing_eng_rd_valid),
    .load_busy         (u_load.busy_q),
    .sch_eng_load_hold (sch_eng_load_hold),
    .load_in_head      (u_load.in_head),
    .eng_gs_buf        (eng_gs_buf),
    .gs_eng_filled     (gs_eng_filled),
    .gs_eng_cancelled  (gs_eng_cancelled),
    .eng_gs_leg_start  (eng_gs_leg_start),
    .gs_eng_leg_done   (gs_eng_leg_done),
    .gs_eng_iterations (gs_eng_iterations),
    .gs_eng_issue_valid(gs_eng_issue_valid),
    .gs_eng_issue      (gs_eng_issue),
    .conv_gs_stop      (conv_gs_stop),
    .issue_running     (u_issue.running_q),
    .issue_second      (u_issue.second_q),
    .issue_pop         (u_issue.pop),
    .issue_push        (u_issue.push),
    .issue_head_error  (u_issue.head_error),
    .issue_count       (u_issue.count_q),
    .issue_wr_ptr      (u_issue.wr_ptr_q),
    .issue_rd_ptr      (u_issue.rd_ptr_q),
    .issue_rd_ptr_next (u_issue.rd_ptr_next_q),
    .issue_rd_ptr_after(u_issue.rd_ptr_after_q),
    .issue_copy        (u_issue.copy_q),
    .issue_copy_entry  ({
      u_issue.fifo_view[u_issue.rd_ptr_after_q].error,
      u_issue.fifo_view[u_issue.rd_ptr_after_q].rec.flags.group_last,
      u_issue.fifo_view[u_issue.rd_ptr_after_q].rec.bank,
      u_issue.fifo_view[u_issue.rd_ptr_next_q].error,
      u_issue.fifo_view[u_issue.rd_ptr_next_q].rec.flags.group_last,
      u_issue.fifo_view[u_issue.rd_ptr_next_q].rec.bank,
      u_issue.fifo_view[u_issue.rd_ptr_q].error,
      u_issue.fifo_view[u_issue.rd_ptr_q].rec.flags.group_last,
      u_issue.fifo_view[u_issue.rd_ptr_q].rec.bank
    }),
    .seq_fetch         (u_issue.u_seq.fetch_valid),
    .pool_write        (u_pool.tbl_commit_q),
    .seq_record        (u_issue.u_seq.record_q),
    .seq_cursor        (u_issue.u_seq.cursor_q[u_issue.u_seq.round_q]),
    .seq_round_ends    (u_issue.u_seq.round_ends_q),
    .seq_cursor_last   (u_issue.u_seq.last_q[u_issue.u_seq.round_q]),
    .seq_round         (u_issue.u_seq.round_q),
    .seq_round_onehot  (u_issue.u_seq.round_onehot_q),
    .seq_active        (u_issue.u_seq.active_q),
    .seq_ahead         (u_issue.u_seq.ahead_q)
);
/* verilator lint_on SYNCASYNCNET */
