// BP engine: graph store and issue, posterior banks, Benes networks, CNPs, VNU and convergence.
module lbv_bp_engine
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx     = 8,
    parameter int unsigned SlotWords  = 160,
    parameter int unsigned CsWords    = 512,
    parameter int unsigned NumRecords = 768,
    parameter bit          HasRelay   = 1'b1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // configuration and tables
    input  logic                         regs_all_tbl_valid,
    input  tbl_wr_t                      regs_all_tbl,
    input  ctx_cfg_t  [      NumCtx-1:0] regs_eng_cfg,
    input  tmpl_dir_t [MaxTemplates-1:0] regs_eng_tmpl,
    input  logic      [      AlphaW-1:0] regs_eng_alpha,
    input  logic      [       BetaW-1:0] regs_eng_beta,
    input  logic                         regs_eng_relay_enable,
    input  logic      [        LegW-1:0] regs_eng_relay_legs,
    input  logic      [        LegW-1:0] regs_eng_relay_solutions,
    input  logic                         regs_eng_osd_enable,
    input  logic                         regs_eng_osd_grow,
    // detector load
    input  logic                         sch_eng_load_valid,
    output logic                         sch_eng_load_ready,
    input  job_t                         sch_eng_load_job,
    input  logic                         sch_eng_load_buf,
    input  logic                         sch_eng_load_hold,
    input  logic                         sch_eng_load_cancel,
    output logic                         eng_sch_loaded,
    // ring reads
    output logic                         eng_ing_rd_valid,
    input  logic                         eng_ing_rd_ready,
    output logic      [        CtxW-1:0] eng_ing_rd_ctx,
    output logic      [   RingAddrW-1:0] eng_ing_rd_addr,
    input  logic                         ing_eng_rd_valid,
    input  logic      [            63:0] ing_eng_rd_data,
    // decode
    input  logic                         sch_eng_start_valid,
    output logic                         sch_eng_start_ready,
    input  job_t                         sch_eng_start_job,
    input  logic                         sch_eng_start_half,
    input  logic                         sch_eng_start_buf,
    input  logic      [             1:0] sch_eng_start_sol,
    output logic                         eng_sch_done_valid,
    output dec_sum_t                     eng_sch_done_sum,
    // prior reads
    output logic                         eng_pg_rd_en,
    output logic                         eng_pg_rd_half,
    output logic      [       WordW-1:0] eng_pg_rd_word,
    input  llr_t      [    NumBanks-1:0] pg_eng_rd_prior,
    // hard-decision export
    output logic                         eng_sol_wr_en,
    output logic                         eng_sol_wr_spare,
    output logic      [             1:0] eng_sol_wr_buf,
    output logic      [       WordW-1:0] eng_sol_wr_word,
    output logic      [    NumBanks-1:0] eng_sol_wr_bits,
    output logic                         eng_sol_swap_valid,
    output logic      [             1:0] eng_sol_swap_buf,
    // events
    output events_t                      eng_regs_events
);

  // CONTROL
  logic                                   ctl_leg_start;
  logic        [ AlphaW-1:0]              ctl_cnp_alpha;
  logic        [  BetaW-1:0]              ctl_cnp_beta;
  job_t                                   eng_gs_job;
  logic                                   eng_gs_buf;
  logic        [   LegW-1:0]              eng_gs_leg;
  logic        [  IterW-1:0]              eng_gs_max_iter;
  logic        [        1:0]              eng_gs_phases;
  logic                                   eng_gs_issue_hold;
  logic                                   gs_eng_issue_valid;
  logic                                   eng_vnu_leg_load;
  logic                                   eng_vnu_leg_bank;
  logic        [  IterW-1:0]              vnu_eng_max_iter;
  logic        [WinRowW-1:0]              eng_conv_rows;
  logic                                   gs_eng_leg_done;
  logic        [  IterW-1:0]              gs_eng_iterations;
  logic                                   gs_eng_graph_error;
  logic                                   gs_eng_parity_error;
  logic                                   conv_eng_converged;
  logic                                   pipe_eng_iteration;
  logic                                   vnu_eng_parity_event;
  logic        [       15:0]              vnu_eng_parity_entry;
  sweep_cmd_t                             eng_vnu_sweep;
  sweep_status_t                          vnu_eng_sweep;
  logic                                   ctl_busy;
  logic        [        1:0][    WordW:0] gs_eng_words;
  logic        [        1:0][WinRowW-1:0] gs_eng_rows;
  logic        [        1:0]              gs_eng_layout_error;
  logic        [        1:0]              gs_eng_laid;
  logic        [        1:0]              gs_eng_filled;
  logic        [        1:0]              gs_eng_cancelled;
  logic                                   gs_eng_load_owed;
  logic                                   ctl_det_wait;
  osd_pass_e                              eng_gs_pass;
  logic                                   eng_gs_pass_parity;
  logic                                   pipe_ctl_resid;
  osd_step_t                              eng_vnu_osd;
  osd_step_status_t                       vnu_eng_osd;
  logic                                   ctl_osd_clear;
  logic                                   ctl_osd_gather;
  logic                                   osd_ctl_row_overflow;
  logic                                   ctl_osd_solve;
  logic                                   osd_ctl_solve_done;
  logic                                   osd_ctl_consistent;
  logic                                   ctl_osd_flip;
  logic                                   osd_ctl_flip_done;
  logic                                   ctl_osd_busy;
  window_outcome_t                        ctl_rpt_window;

  lbv_bp_engine_ctl #(
      .NumCtx   (NumCtx),
      .SlotWords(SlotWords),
      .HasRelay (HasRelay)
  ) u_ctl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_eng_cfg            (regs_eng_cfg),
      .regs_eng_alpha          (regs_eng_alpha),
      .regs_eng_beta           (regs_eng_beta),
      .regs_eng_relay_enable   (regs_eng_relay_enable),
      .regs_eng_relay_legs     (regs_eng_relay_legs),
      .regs_eng_relay_solutions(regs_eng_relay_solutions),
      .regs_eng_osd_enable     (regs_eng_osd_enable),
      .regs_eng_osd_grow       (regs_eng_osd_grow),
      .ctl_cnp_alpha           (ctl_cnp_alpha),
      .ctl_cnp_beta            (ctl_cnp_beta),
      .sch_eng_start_valid     (sch_eng_start_valid),
      .sch_eng_start_ready     (sch_eng_start_ready),
      .sch_eng_start_job       (sch_eng_start_job),
      .sch_eng_start_half      (sch_eng_start_half),
      .sch_eng_start_buf       (sch_eng_start_buf),
      .sch_eng_start_sol       (sch_eng_start_sol),
      .eng_sch_done_valid      (eng_sch_done_valid),
      .eng_sch_done_sum        (eng_sch_done_sum),
      .gs_eng_words            (gs_eng_words),
      .gs_eng_rows             (gs_eng_rows),
      .gs_eng_layout_error     (gs_eng_layout_error),
      .gs_eng_laid             (gs_eng_laid),
      .gs_eng_filled           (gs_eng_filled),
      .gs_eng_cancelled        (gs_eng_cancelled),
      .ctl_leg_start           (ctl_leg_start),
      .eng_gs_job              (eng_gs_job),
      .eng_gs_buf              (eng_gs_buf),
      .eng_gs_leg              (eng_gs_leg),
      .eng_gs_max_iter         (eng_gs_max_iter),
      .eng_gs_phases           (eng_gs_phases),
      .eng_gs_pass             (eng_gs_pass),
      .eng_gs_pass_parity      (eng_gs_pass_parity),
      .eng_gs_issue_hold       (eng_gs_issue_hold),
      .eng_vnu_leg_load        (eng_vnu_leg_load),
      .eng_vnu_leg_bank        (eng_vnu_leg_bank),
      .vnu_eng_max_iter        (vnu_eng_max_iter),
      .eng_conv_rows           (eng_conv_rows),
      .gs_eng_issue_valid      (gs_eng_issue_valid),
      .gs_eng_leg_done         (gs_eng_leg_done),
      .gs_eng_graph_error      (gs_eng_graph_error),
      .gs_eng_parity_error     (gs_eng_parity_error),
      .conv_eng_converged      (conv_eng_converged),
      .pipe_ctl_iteration      (pipe_eng_iteration),
      .pipe_ctl_resid          (pipe_ctl_resid),
      .vnu_eng_parity_event    (vnu_eng_parity_event),
      .eng_vnu_sweep           (eng_vnu_sweep),
      .vnu_eng_sweep           (vnu_eng_sweep),
      .eng_vnu_osd             (eng_vnu_osd),
      .vnu_eng_osd             (vnu_eng_osd),
      .ctl_osd_clear           (ctl_osd_clear),
      .ctl_osd_gather          (ctl_osd_gather),
      .osd_ctl_row_overflow    (osd_ctl_row_overflow),
      .ctl_osd_solve           (ctl_osd_solve),
      .osd_ctl_solve_done      (osd_ctl_solve_done),
      .osd_ctl_consistent      (osd_ctl_consistent),
      .ctl_osd_flip            (ctl_osd_flip),
      .osd_ctl_flip_done       (osd_ctl_flip_done),
      .eng_sol_swap_valid      (eng_sol_swap_valid),
      .eng_sol_swap_buf        (eng_sol_swap_buf),
      .ctl_busy                (ctl_busy),
      .ctl_det_wait            (ctl_det_wait),
      .ctl_osd_busy            (ctl_osd_busy),
      .ctl_rpt_window          (ctl_rpt_window)
  );

  // GRAPH STORE AND ISSUE
  issue_rec_t                gs_eng_issue;
  logic                      pipe_eng_wb_valid;
  bank_addr_t [NumBanks-1:0] pipe_eng_wb_addr;
  logic                      pipe_gs_wb_valid_t18;
  bank_addr_t [NumBanks-1:0] pipe_gs_wb_addr_t18;
  logic                      pipe_gs_wb_valid_t17;
  bank_addr_t [NumBanks-1:0] pipe_gs_wb_addr_t17;
  logic                      conv_gs_stop;
  logic                      gs_eng_stall;
  logic                      gs_eng_record;
  logic       [         7:0] gs_eng_edges;
  logic                      gs_eng_parity_event;
  logic       [        15:0] gs_eng_parity_entry;

  lbv_graph_store #(
      .NumCtx    (NumCtx),
      .SlotWords (SlotWords),
      .CsWords   (CsWords),
      .NumRecords(NumRecords)
  ) u_graph_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_all_tbl_valid (regs_all_tbl_valid),
      .regs_all_tbl       (regs_all_tbl),
      .regs_gs_cfg        (regs_eng_cfg),
      .regs_gs_tmpl       (regs_eng_tmpl),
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
      .eng_gs_leg_start   (ctl_leg_start),
      .eng_gs_job         (eng_gs_job),
      .eng_gs_buf         (eng_gs_buf),
      .eng_gs_leg         (eng_gs_leg),
      .eng_gs_max_iter    (eng_gs_max_iter),
      .eng_gs_phases      (eng_gs_phases),
      .eng_gs_pass        (eng_gs_pass),
      .eng_gs_pass_parity (eng_gs_pass_parity),
      .eng_gs_issue_hold  (eng_gs_issue_hold),
      .gs_eng_leg_done    (gs_eng_leg_done),
      .gs_eng_iterations  (gs_eng_iterations),
      .gs_eng_graph_error (gs_eng_graph_error),
      .gs_eng_parity_error(gs_eng_parity_error),
      .gs_eng_issue_valid (gs_eng_issue_valid),
      .gs_eng_issue       (gs_eng_issue),
      .eng_gs_wb_valid    (pipe_eng_wb_valid),
      .eng_gs_wb_addr     (pipe_eng_wb_addr),
      .eng_gs_wb_valid_t18(pipe_gs_wb_valid_t18),
      .eng_gs_wb_addr_t18 (pipe_gs_wb_addr_t18),
      .eng_gs_wb_valid_t17(pipe_gs_wb_valid_t17),
      .eng_gs_wb_addr_t17 (pipe_gs_wb_addr_t17),
      .conv_gs_stop       (conv_gs_stop),
      .gs_eng_stall       (gs_eng_stall),
      .gs_eng_record      (gs_eng_record),
      .gs_eng_edges       (gs_eng_edges),
      .gs_eng_parity_event(gs_eng_parity_event),
      .gs_eng_parity_entry(gs_eng_parity_entry)
  );

  // DELAY LINE
  logic                             pipe_rdn_valid_t3;
  logic        [BenesBits-1:0]      pipe_rdn_ctl_t3;
  logic                             pipe_vnu_valid_t14;
  osd_pass_e                        pipe_vnu_pass_t14;
  logic                             pipe_conv_valid_t15;
  osd_pass_e                        pipe_vnu_wr_pass;
  logic        [ NumBanks-1:0]      pipe_vnu_wr_keep;
  logic        [ NumBanks-1:0]      wnb_pipe_keep;
  logic                             pipe_eng_valid_t15;
  logic        [BenesBits-1:0]      pipe_wnb_ctl_t15;
  seg_result_t [   NumCnp-1:0][1:0] pipe_conv_seg_t15;
  logic        [   NumCnp-1:0]      pipe_conv_pair_t15;
  logic                             pipe_conv_group_last_t15;
  logic                             pipe_vnu_wr_kill;
  logic                             pipe_vnu_wr_tag;
  post_t       [ NumBanks-1:0]      pipe_vnu_wr_post;
  logic        [   NumCnp-1:0]      gs_pipe_pair;
  post_t       [ NumBanks-1:0]      wnb_pipe_post;
  seg_result_t [   NumCnp-1:0][1:0] cnp_conv_seg;
  lane_wr_t    [ NumBanks-1:0]      wnb_bank;
  logic                             conv_eng_kill;

  for (genvar k = 0; k < NumCnp; k++) begin : g_issue_pair
    assign gs_pipe_pair[k] = gs_eng_issue.cnp[k].pair;
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_write_post
    assign wnb_pipe_post[b] = wnb_bank[b].post;
    assign wnb_pipe_keep[b] = wnb_bank[b].valid;
  end

  lbv_bp_engine_pipe u_pipe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .gs_pipe_issue_valid     (gs_eng_issue_valid),
      .gs_pipe_iter_parity     (gs_eng_issue.flags.iter_parity),
      .gs_pipe_group_last      (gs_eng_issue.flags.group_last),
      .gs_pipe_pass            (gs_eng_issue.flags.pass),
      .gs_pipe_pair            (gs_pipe_pair),
      .gs_pipe_benes           (gs_eng_issue.benes),
      .gs_pipe_bank            (gs_eng_issue.bank),
      .ctl_pipe_leg_start      (ctl_leg_start),
      .pipe_rdn_valid_t3       (pipe_rdn_valid_t3),
      .pipe_rdn_ctl_t3         (pipe_rdn_ctl_t3),
      .pipe_vnu_valid_t14      (pipe_vnu_valid_t14),
      .pipe_vnu_pass_t14       (pipe_vnu_pass_t14),
      .cnp_pipe_seg            (cnp_conv_seg),
      .pipe_eng_valid_t15      (pipe_eng_valid_t15),
      .pipe_wnb_ctl_t15        (pipe_wnb_ctl_t15),
      .pipe_conv_seg_t15       (pipe_conv_seg_t15),
      .pipe_conv_pair_t15      (pipe_conv_pair_t15),
      .pipe_conv_group_last_t15(pipe_conv_group_last_t15),
      .pipe_conv_valid_t15     (pipe_conv_valid_t15),
      .conv_pipe_kill          (conv_eng_kill),
      .pipe_eng_iteration      (pipe_eng_iteration),
      .pipe_ctl_resid          (pipe_ctl_resid),
      .pipe_gs_wb_valid_t17    (pipe_gs_wb_valid_t17),
      .pipe_gs_wb_addr_t17     (pipe_gs_wb_addr_t17),
      .pipe_gs_wb_valid_t18    (pipe_gs_wb_valid_t18),
      .pipe_gs_wb_addr_t18     (pipe_gs_wb_addr_t18),
      .wnb_pipe_post           (wnb_pipe_post),
      .wnb_pipe_keep           (wnb_pipe_keep),
      .pipe_eng_wb_valid       (pipe_eng_wb_valid),
      .pipe_eng_wb_addr        (pipe_eng_wb_addr),
      .pipe_vnu_wr_kill        (pipe_vnu_wr_kill),
      .pipe_vnu_wr_tag         (pipe_vnu_wr_tag),
      .pipe_vnu_wr_post        (pipe_vnu_wr_post),
      .pipe_vnu_wr_pass        (pipe_vnu_wr_pass),
      .pipe_vnu_wr_keep        (pipe_vnu_wr_keep)
  );

  // BANK SIDE AND READ NETWORK
  lane_rd_t [NumBanks-1:0] vnu_rdn_bank;
  lane_rd_t [NumLanes-1:0] rdn_cnp_lane;

  lbv_benes #(
      .Width  ($bits(lane_rd_t)),
      .Reverse(1'b0)
  ) u_read_benes (
      .clk            (clk),
      .rst_n          (rst_n),
      .src_benes_valid(pipe_rdn_valid_t3),
      .src_benes_ctl  (pipe_rdn_ctl_t3),
      .src_benes_data (vnu_rdn_bank),
      .benes_dst_data (rdn_cnp_lane)
  );

  // CHECK-NODE PROCESSORS
  logic  [  NumCnp-1:0] cnp_vnu_valid;
  post_t [NumLanes-1:0] cnp_vnu_q;
  llr_t  [NumLanes-1:0] cnp_vnu_r;
  logic  [NumLanes-1:0] cnp_vnu_lane_valid;
  logic  [NumLanes-1:0] cnp_vnu_sign;
  logic  [NumLanes-1:0] cnp_vnu_row_flag;

  for (genvar k = 0; k < NumCnp; k++) begin : g_cnp
    lbv_cnp #(
        .CsWords(CsWords)
    ) u_cnp (
        .clk               (clk),
        .rst_n             (rst_n),
        .regs_cnp_alpha    (ctl_cnp_alpha),
        .regs_cnp_beta     (ctl_cnp_beta),
        .gs_cnp_valid      (gs_eng_issue_valid),
        .gs_cnp_ctl        (gs_eng_issue.cnp[k]),
        .gs_cnp_first_iter (gs_eng_issue.flags.first_iter),
        .gs_cnp_pass       (gs_eng_issue.flags.pass),
        .rdn_cnp_lane      (rdn_cnp_lane[k*CnpLanes+:CnpLanes]),
        .cnp_vnu_valid     (cnp_vnu_valid[k]),
        .cnp_vnu_q         (cnp_vnu_q[k*CnpLanes+:CnpLanes]),
        .cnp_vnu_r         (cnp_vnu_r[k*CnpLanes+:CnpLanes]),
        .cnp_vnu_lane_valid(cnp_vnu_lane_valid[k*CnpLanes+:CnpLanes]),
        .cnp_vnu_sign      (cnp_vnu_sign[k*CnpLanes+:CnpLanes]),
        .cnp_vnu_row_flag  (cnp_vnu_row_flag[k*CnpLanes+:CnpLanes]),
        .cnp_conv_seg      (cnp_conv_seg[k])
    );
  end

  // VARIABLE-NODE UPDATE AND BANKS
  lane_wr_t   [NumLanes-1:0]            vnu_wnb_lane;
  logic       [NumLanes-1:0]            vnu_conv_flip;
  logic       [NumBanks-1:0]            vnu_pm_rd_en;
  logic       [NumBanks-1:0][WordW-1:0] vnu_pm_rd_word;
  post_word_t [NumBanks-1:0]            pm_vnu_rd_data;
  logic       [NumBanks-1:0]            vnu_pm_wr_en;
  logic       [NumBanks-1:0][WordW-1:0] vnu_pm_wr_word;
  post_word_t [NumBanks-1:0]            vnu_pm_wr_data;
  logic                                 vnu_osd_col_valid;
  osd_col_t                             vnu_osd_col;
  logic       [       OsdColW:0]        osd_vnu_col_count;
  logic                                 osd_vnu_flip_valid;
  osd_col_t                             osd_vnu_flip;

  lbv_vnu #(
      .SlotWords(SlotWords),
      .HasRelay (HasRelay)
  ) u_vnu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_all_tbl_valid   (regs_all_tbl_valid),
      .regs_all_tbl         (regs_all_tbl),
      .eng_vnu_leg_load     (eng_vnu_leg_load),
      .eng_vnu_leg          (eng_gs_leg),
      .eng_vnu_leg_bank     (eng_vnu_leg_bank),
      .vnu_eng_max_iter     (vnu_eng_max_iter),
      .vnu_eng_parity_event (vnu_eng_parity_event),
      .vnu_eng_parity_entry (vnu_eng_parity_entry),
      .eng_vnu_rd_valid     (gs_eng_issue_valid),
      .eng_vnu_rd_bank      (gs_eng_issue.bank),
      .eng_vnu_first_iter   (gs_eng_issue.flags.first_iter),
      .eng_vnu_iter_parity  (gs_eng_issue.flags.iter_parity),
      .eng_vnu_pass         (gs_eng_issue.flags.pass),
      .vnu_rdn_bank         (vnu_rdn_bank),
      .cnp_vnu_valid        (pipe_vnu_valid_t14),
      .cnp_vnu_q            (cnp_vnu_q),
      .cnp_vnu_r            (cnp_vnu_r),
      .cnp_vnu_lane_valid   (cnp_vnu_lane_valid),
      .cnp_vnu_sign         (cnp_vnu_sign),
      .cnp_vnu_row_flag     (cnp_vnu_row_flag),
      .pipe_vnu_pass_t14    (pipe_vnu_pass_t14),
      .vnu_wnb_lane         (vnu_wnb_lane),
      .vnu_conv_flip        (vnu_conv_flip),
      .eng_vnu_wr_valid     (pipe_eng_wb_valid),
      .eng_vnu_wr_kill      (pipe_vnu_wr_kill),
      .eng_vnu_wr_tag       (pipe_vnu_wr_tag),
      .eng_vnu_wr_bank      (pipe_eng_wb_addr),
      .eng_vnu_wr_post      (pipe_vnu_wr_post),
      .pipe_vnu_wr_pass     (pipe_vnu_wr_pass),
      .pipe_vnu_wr_keep     (pipe_vnu_wr_keep),
      .eng_vnu_sweep        (eng_vnu_sweep),
      .vnu_eng_sweep        (vnu_eng_sweep),
      .eng_vnu_osd          (eng_vnu_osd),
      .vnu_eng_osd          (vnu_eng_osd),
      .osd_vnu_col_count    (osd_vnu_col_count),
      .vnu_osd_col_valid    (vnu_osd_col_valid),
      .vnu_osd_col          (vnu_osd_col),
      .osd_vnu_flip_valid   (osd_vnu_flip_valid),
      .osd_vnu_flip         (osd_vnu_flip),
      .vnu_pg_rd_en         (eng_pg_rd_en),
      .vnu_pg_rd_half       (eng_pg_rd_half),
      .vnu_pg_rd_word       (eng_pg_rd_word),
      .pg_vnu_rd_prior      (pg_eng_rd_prior),
      .vnu_sol_wr_en        (eng_sol_wr_en),
      .vnu_sol_wr_spare     (eng_sol_wr_spare),
      .vnu_sol_wr_buf       (eng_sol_wr_buf),
      .vnu_sol_wr_word      (eng_sol_wr_word),
      .vnu_sol_wr_bits      (eng_sol_wr_bits),
      .vnu_pm_rd_en         (vnu_pm_rd_en),
      .vnu_pm_rd_word       (vnu_pm_rd_word),
      .pm_vnu_rd_data       (pm_vnu_rd_data),
      .vnu_pm_wr_en         (vnu_pm_wr_en),
      .vnu_pm_wr_word       (vnu_pm_wr_word),
      .vnu_pm_wr_data       (vnu_pm_wr_data)
  );

  lbv_post_mem #(
      .SlotWords(SlotWords)
  ) u_post_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .vnu_pm_rd_en  (vnu_pm_rd_en),
      .vnu_pm_rd_word(vnu_pm_rd_word),
      .pm_vnu_rd_data(pm_vnu_rd_data),
      .vnu_pm_wr_en  (vnu_pm_wr_en),
      .vnu_pm_wr_word(vnu_pm_wr_word),
      .vnu_pm_wr_data(vnu_pm_wr_data)
  );

  // WRITE NETWORK
  lbv_benes #(
      .Width  ($bits(lane_wr_t)),
      .Reverse(1'b1)
  ) u_write_benes (
      .clk            (clk),
      .rst_n          (rst_n),
      .src_benes_valid(pipe_eng_valid_t15),
      .src_benes_ctl  (pipe_wnb_ctl_t15),
      .src_benes_data (vnu_wnb_lane),
      .benes_dst_data (wnb_bank)
  );

  // CONVERGENCE
  lbv_conv u_conv (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_conv_leg_start (ctl_leg_start),
      .eng_conv_rows      (eng_conv_rows),
      .eng_conv_valid     (pipe_conv_valid_t15),
      .vnu_conv_flip      (vnu_conv_flip),
      .eng_conv_seg       (pipe_conv_seg_t15),
      .eng_conv_pair      (pipe_conv_pair_t15),
      .eng_conv_group_last(pipe_conv_group_last_t15),
      .conv_eng_kill      (conv_eng_kill),
      .conv_gs_stop       (conv_gs_stop),
      .conv_eng_converged (conv_eng_converged)
  );

  // POST-PROCESSOR
  logic     [OsdRowPorts-1:0] rows_osd_valid;
  osd_row_t [OsdRowPorts-1:0] rows_osd_row;

  lbv_osd_rows u_osd_rows (
      .clk                (clk),
      .rst_n              (rst_n),
      .pipe_rows_valid_t14(pipe_vnu_valid_t14),
      .pipe_rows_pass_t14 (pipe_vnu_pass_t14),
      .cnp_rows_q         (cnp_vnu_q),
      .cnp_rows_mark      (cnp_vnu_sign),
      .cnp_rows_lane_valid(cnp_vnu_lane_valid),
      .cnp_rows_seg       (cnp_conv_seg),
      .rows_osd_valid     (rows_osd_valid),
      .rows_osd_row       (rows_osd_row)
  );

  lbv_osd u_osd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_osd_clear       (ctl_osd_clear),
      .vnu_osd_col_valid   (vnu_osd_col_valid),
      .vnu_osd_col         (vnu_osd_col),
      .osd_vnu_col_count   (osd_vnu_col_count),
      .ctl_osd_gather      (ctl_osd_gather),
      .rows_osd_valid      (rows_osd_valid),
      .rows_osd_row        (rows_osd_row),
      .osd_ctl_row_overflow(osd_ctl_row_overflow),
      .ctl_osd_solve       (ctl_osd_solve),
      .osd_ctl_solve_done  (osd_ctl_solve_done),
      .osd_ctl_consistent  (osd_ctl_consistent),
      .ctl_osd_flip        (ctl_osd_flip),
      .osd_vnu_flip_valid  (osd_vnu_flip_valid),
      .osd_vnu_flip        (osd_vnu_flip),
      .osd_ctl_flip_done   (osd_ctl_flip_done)
  );

  // PARITY REPORTS AND EVENTS
  lbv_bp_engine_report u_report (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sch_rpt_start_valid        (sch_eng_start_valid),
      .ctl_rpt_start_ready        (sch_eng_start_ready),
      .gs_rpt_parity_event        (gs_eng_parity_event),
      .gs_rpt_parity_entry        (gs_eng_parity_entry),
      .vnu_rpt_parity_event       (vnu_eng_parity_event),
      .vnu_rpt_parity_entry       (vnu_eng_parity_entry),
      .ctl_rpt_busy               (ctl_busy),
      .ctl_rpt_det_wait           (ctl_det_wait),
      .ctl_rpt_window             (ctl_rpt_window),
      .ctl_rpt_osd_busy           (ctl_osd_busy),
      .gs_rpt_record              (gs_eng_record),
      .gs_rpt_edges               (gs_eng_edges),
      .gs_rpt_stall               (gs_eng_stall),
      .gs_rpt_load_owed           (gs_eng_load_owed),
      .pipe_rpt_iteration         (pipe_eng_iteration),
      .rpt_regs_events            (eng_regs_events)
  );

  // The issue flags' leg number, the processors' own valid outputs and the
  // issue's iteration count are covered by the checker.
  logic unused_engine;

  assign unused_engine = ^{gs_eng_issue.flags.leg, cnp_vnu_valid, gs_eng_iterations};

endmodule
