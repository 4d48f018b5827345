// Graph store: record pool, detector buffers with the window layout, and issue.
module lbv_graph_store
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx     = 8,
    parameter int unsigned SlotWords  = 160,
    parameter int unsigned CsWords    = 512,
    parameter int unsigned NumRecords = 768
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // table bus
    input  logic                                    regs_all_tbl_valid,
    input  tbl_wr_t                                 regs_all_tbl,
    input  ctx_cfg_t   [      NumCtx-1:0]           regs_gs_cfg,
    input  tmpl_dir_t  [MaxTemplates-1:0]           regs_gs_tmpl,
    // detector load
    input  logic                                    sch_eng_load_valid,
    output logic                                    sch_eng_load_ready,
    input  job_t                                    sch_eng_load_job,
    input  logic                                    sch_eng_load_buf,
    input  logic                                    sch_eng_load_hold,
    input  logic                                    sch_eng_load_cancel,
    output logic                                    eng_sch_loaded,
    // ring reads
    output logic                                    eng_ing_rd_valid,
    input  logic                                    eng_ing_rd_ready,
    output logic       [        CtxW-1:0]           eng_ing_rd_ctx,
    output logic       [   RingAddrW-1:0]           eng_ing_rd_addr,
    input  logic                                    ing_eng_rd_valid,
    input  logic       [            63:0]           ing_eng_rd_data,
    // layout of each detector buffer
    output logic       [             1:0][ WordW:0] gs_eng_words,
    output logic       [             1:0][WinRowW-1:0] gs_eng_rows,
    output logic       [             1:0]           gs_eng_layout_error,
    output logic       [             1:0]           gs_eng_laid,
    output logic       [             1:0]           gs_eng_filled,
    output logic       [             1:0]           gs_eng_cancelled,
    output logic                                    gs_eng_load_owed,
    // leg control
    input  logic                                    eng_gs_leg_start,
    /* verilator lint_off UNUSEDSIGNAL */  // a job also carries the other units' fields
    input  job_t                                    eng_gs_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    eng_gs_buf,
    input  logic       [        LegW-1:0]           eng_gs_leg,
    input  logic       [       IterW-1:0]           eng_gs_max_iter,
    input  logic       [             1:0]           eng_gs_phases,
    input  osd_pass_e                               eng_gs_pass,
    input  logic                                    eng_gs_pass_parity,
    input  logic                                    eng_gs_issue_hold,
    output logic                                    gs_eng_leg_done,
    output logic       [       IterW-1:0]           gs_eng_iterations,
    output logic                                    gs_eng_graph_error,
    output logic                                    gs_eng_parity_error,
    // issue and write stage
    output logic                                    gs_eng_issue_valid,
    output issue_rec_t                              gs_eng_issue,
    input  logic                                    eng_gs_wb_valid,
    input  bank_addr_t [    NumBanks-1:0]           eng_gs_wb_addr,
    input  logic                                    eng_gs_wb_valid_t18,
    input  bank_addr_t [    NumBanks-1:0]           eng_gs_wb_addr_t18,
    input  logic                                    eng_gs_wb_valid_t17,
    input  bank_addr_t [    NumBanks-1:0]           eng_gs_wb_addr_t17,
    input  logic                                    conv_gs_stop,
    // events
    output logic                                    gs_eng_stall,
    output logic                                    gs_eng_record,
    output logic       [             7:0]           gs_eng_edges,
    output logic                                    gs_eng_parity_event,
    output logic       [            15:0]           gs_eng_parity_entry
);

  localparam int unsigned StoredW = 33;
  localparam int unsigned BeatW = 6;

  // RECORD POOL
  logic issue_pool_rd_en;
  logic [RecW-1:0] issue_pool_rd_addr;
  logic [GraphRecWords-1:0][StoredW-1:0] pool_issue_rd_word;
  logic [RecW-1:0] issue_pool_gl_addr;
  logic pool_issue_gl;

  lbv_graph_store_pool #(
      .NumRecords(NumRecords)
  ) u_pool (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_all_tbl_valid(regs_all_tbl_valid),
      .regs_all_tbl      (regs_all_tbl),
      .issue_pool_rd_en  (issue_pool_rd_en),
      .issue_pool_rd_addr(issue_pool_rd_addr),
      .pool_issue_rd_word(pool_issue_rd_word),
      .issue_pool_gl_addr(issue_pool_gl_addr),
      .pool_issue_gl     (pool_issue_gl)
  );

  // DETECTOR LOADER AND LAYOUT
  logic [1:0][DetVecBits-1:0] load_issue_det;
  logic [1:0][MaxRounds-1:0][WordW-1:0] load_issue_base;
  logic [1:0][MaxRounds-1:0][WordW-1:0] load_issue_words;
  logic [1:0][MaxRounds-1:0][CsSlotW-1:0] load_issue_cs_base;
  logic [1:0][MaxRounds-1:0][CsSlotW-1:0] load_issue_cs_words;
  logic [1:0][MaxRounds-1:0][BeatW-1:0] load_issue_det_beat;
  logic [1:0][MaxRounds-1:0][RecW-1:0] load_issue_rec_base;
  logic [1:0][MaxRounds-1:0][RecW-1:0] load_issue_rec_end;

  lbv_graph_store_load #(
      .NumCtx    (NumCtx),
      .SlotWords (SlotWords),
      .CsWords   (CsWords),
      .NumRecords(NumRecords)
  ) u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_gs_cfg        (regs_gs_cfg),
      .regs_gs_tmpl       (regs_gs_tmpl),
      .sch_eng_load_valid (sch_eng_load_valid),
      .sch_eng_load_ready (sch_eng_load_ready),
      .sch_eng_load_job   (sch_eng_load_job),
      .sch_eng_load_buf   (sch_eng_load_buf),
      .sch_eng_load_hold  (sch_eng_load_hold),
      .sch_eng_load_cancel(sch_eng_load_cancel),
      .eng_sch_loaded     (eng_sch_loaded),
      .eng_ing_rd_valid   (eng_ing_rd_valid),
      .eng_ing_rd_ready   (eng_ing_rd_ready),
      .eng_ing_rd_ctx     (eng_ing_rd_ctx),
      .eng_ing_rd_addr    (eng_ing_rd_addr),
      .ing_eng_rd_valid   (ing_eng_rd_valid),
      .ing_eng_rd_data    (ing_eng_rd_data),
      .gs_eng_words       (gs_eng_words),
      .gs_eng_rows        (gs_eng_rows),
      .gs_eng_layout_error(gs_eng_layout_error),
      .gs_eng_laid        (gs_eng_laid),
      .gs_eng_filled      (gs_eng_filled),
      .gs_eng_cancelled   (gs_eng_cancelled),
      .gs_eng_load_owed   (gs_eng_load_owed),
      .load_issue_det     (load_issue_det),
      .load_issue_base    (load_issue_base),
      .load_issue_words   (load_issue_words),
      .load_issue_cs_base (load_issue_cs_base),
      .load_issue_cs_words(load_issue_cs_words),
      .load_issue_det_beat(load_issue_det_beat),
      .load_issue_rec_base(load_issue_rec_base),
      .load_issue_rec_end (load_issue_rec_end)
  );

  // ISSUE
  lbv_graph_store_issue #(
      .SlotWords(SlotWords)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_gs_leg_start   (eng_gs_leg_start),
      .eng_gs_buf         (eng_gs_buf),
      .eng_gs_phases      (eng_gs_phases),
      .leg_rounds         (eng_gs_job.rounds),
      .eng_gs_leg         (eng_gs_leg),
      .eng_gs_max_iter    (eng_gs_max_iter),
      .eng_gs_pass        (eng_gs_pass),
      .eng_gs_pass_parity (eng_gs_pass_parity),
      .eng_gs_issue_hold  (eng_gs_issue_hold),
      .gs_eng_leg_done    (gs_eng_leg_done),
      .gs_eng_iterations  (gs_eng_iterations),
      .gs_eng_graph_error (gs_eng_graph_error),
      .gs_eng_parity_error(gs_eng_parity_error),
      .load_issue_det     (load_issue_det),
      .load_issue_base    (load_issue_base),
      .load_issue_words   (load_issue_words),
      .load_issue_cs_base (load_issue_cs_base),
      .load_issue_cs_words(load_issue_cs_words),
      .load_issue_det_beat(load_issue_det_beat),
      .load_issue_rec_base(load_issue_rec_base),
      .load_issue_rec_end (load_issue_rec_end),
      .issue_pool_rd_en   (issue_pool_rd_en),
      .issue_pool_rd_addr (issue_pool_rd_addr),
      .pool_issue_rd_word (pool_issue_rd_word),
      .issue_pool_gl_addr (issue_pool_gl_addr),
      .pool_issue_gl      (pool_issue_gl),
      .gs_eng_issue_valid (gs_eng_issue_valid),
      .gs_eng_issue       (gs_eng_issue),
      .eng_gs_wb_valid    (eng_gs_wb_valid),
      .eng_gs_wb_addr     (eng_gs_wb_addr),
      .eng_gs_wb_valid_t18(eng_gs_wb_valid_t18),
      .eng_gs_wb_addr_t18 (eng_gs_wb_addr_t18),
      .eng_gs_wb_valid_t17(eng_gs_wb_valid_t17),
      .eng_gs_wb_addr_t17 (eng_gs_wb_addr_t17),
      .conv_gs_stop       (conv_gs_stop),
      .gs_eng_stall       (gs_eng_stall),
      .gs_eng_record      (gs_eng_record),
      .gs_eng_edges       (gs_eng_edges),
      .gs_eng_parity_event(gs_eng_parity_event),
      .gs_eng_parity_entry(gs_eng_parity_entry)
  );

endmodule
