// Decoder top level: reset synchronizer and every unit, connected by name.
module lbv_top
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8,
    parameter int unsigned SlotWords = 160,
    parameter int unsigned CsWords = 512,
    parameter int unsigned NumRecords = 768,
    parameter int unsigned MechEntries = 32768,
    parameter int unsigned ObsEntries = 4096,
    parameter int unsigned BndEntries = 4096,
    parameter int unsigned SchedEntries = 65536,
    parameter int unsigned NumSchedules = 256,
    parameter bit HasRelay = 1'b1,
    parameter bit HasHeat = 1'b1,
    parameter bit HasCorr = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // measurement rounds
    input  logic        s_axis_syn_tvalid,
    output logic        s_axis_syn_tready,
    input  logic [63:0] s_axis_syn_tdata,
    input  logic        s_axis_syn_tlast,

    // result packets
    output logic        m_axis_res_tvalid,
    input  logic        m_axis_res_tready,
    output logic [63:0] m_axis_res_tdata,
    output logic        m_axis_res_tlast,

    // registers
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // table loads
    output logic [ 31:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,

    output logic irq
);

  // RESET
  logic rst_n_sync;

  lbv_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // CONFIGURATION AND TABLE BUS
  ctx_cfg_t    [      NumCtx-1:0] regs_all_cfg;
  tmpl_dir_t   [MaxTemplates-1:0] regs_all_tmpl;
  logic        [      AlphaW-1:0] regs_eng_alpha;
  logic        [       BetaW-1:0] regs_eng_beta;
  logic                           regs_cmt_corr_out;
  logic                           regs_eng_relay_enable;
  logic        [        LegW-1:0] regs_eng_relay_legs;
  logic        [        LegW-1:0] regs_eng_relay_solutions;
  logic                           regs_eng_osd_enable;
  logic                           regs_eng_osd_grow;
  logic        [             3:0] regs_pg_pwl_shift;
  logic                           regs_all_tbl_valid;
  tbl_wr_t                        regs_all_tbl;
  logic        [      NumCtx-1:0] regs_ing_abort;
  logic                           regs_ing_abort_next;
  logic        [      NumCtx-1:0] regs_sch_abort;

  // STATUS AND EVENTS
  ctx_status_t [      NumCtx-1:0] ing_regs_status;
  logic                           ing_regs_bad_packet;
  events_t                        eng_regs_events;
  events_t                        cmt_regs_events;
  events_t                        sch_regs_events;
  logic                           pg_regs_parity_valid;
  logic        [             2:0] pg_regs_parity_count;
  logic        [            15:0] pg_regs_parity_entry;
  tbl_id_e                        pg_regs_parity_table;
  logic        [             1:0] cmt_regs_parity_count;

  // TABLE BANKS AND STRUCTURAL UPDATE
  logic        [      NumCtx-1:0] regs_ing_tbl_bank;
  logic                           ing_regs_form_valid;
  logic                           ing_regs_form_bank;
  logic                           sch_regs_win_done_valid;
  logic                           sch_regs_win_done_bank;
  logic                           regs_sch_struct_req;
  logic                           sch_regs_struct_grant;

  // DESCRIPTOR LOADS
  logic                           dq_dma_req_valid;
  dma_req_t                       dq_dma_req;
  logic                           dma_tbl_ready;
  logic                           dq_dma_req_ready;
  logic                           dma_dq_done_valid;
  logic                           dma_dq_done_error;
  logic                           dma_tbl_valid;
  tbl_wr_t                        dma_tbl;
  logic                           dma_regs_beat;

  // JOBS, RING AND CARRIES
  logic                           ing_sch_job_valid;
  logic                           ing_sch_job_ready;
  job_t                           ing_sch_job;
  logic        [      NumCtx-1:0] ing_sch_carry_wait;
  logic                           sch_ing_free_valid;
  ring_free_t                     sch_ing_free;
  logic                           eng_ing_rd_valid;
  logic                           eng_ing_rd_ready;
  logic        [        CtxW-1:0] eng_ing_rd_ctx;
  logic        [   RingAddrW-1:0] eng_ing_rd_addr;
  logic                           ing_eng_rd_valid;
  logic        [            63:0] ing_eng_rd_data;
  logic                           cmt_ing_carry_valid;
  logic                           cmt_ing_carry_ready;
  carry_t                         cmt_ing_carry;

  // PRIORS
  logic                           sch_pg_start_valid;
  logic                           sch_pg_start_ready;
  job_t                           sch_pg_start_job;
  logic                           sch_pg_start_half;
  logic                           pg_sch_done;
  logic                           pg_sch_done_parity;
  logic                           eng_pg_rd_en;
  logic                           eng_pg_rd_half;
  logic        [       WordW-1:0] eng_pg_rd_word;
  llr_t        [    NumBanks-1:0] pg_eng_rd_prior;

  // DETECTOR LOAD AND DECODE
  logic                           sch_eng_load_valid;
  logic                           sch_eng_load_ready;
  job_t                           sch_eng_load_job;
  logic                           sch_eng_load_buf;
  logic                           sch_eng_load_hold;
  logic                           sch_eng_load_cancel;
  logic                           eng_sch_loaded;
  logic                           sch_eng_start_valid;
  logic                           sch_eng_start_ready;
  job_t                           sch_eng_start_job;
  logic                           sch_eng_start_half;
  logic                           sch_eng_start_buf;
  logic        [             1:0] sch_eng_start_sol;
  logic                           eng_sch_done_valid;
  dec_sum_t                       eng_sch_done_sum;

  // SOLUTIONS AND COMMIT
  logic                           eng_sol_wr_en;
  logic                           eng_sol_wr_spare;
  logic        [             1:0] eng_sol_wr_buf;
  logic                           eng_sol_swap_valid;
  logic        [             1:0] eng_sol_swap_buf;
  logic        [       WordW-1:0] eng_sol_wr_word;
  logic        [    NumBanks-1:0] eng_sol_wr_bits;
  logic                           cmt_sol_rd_en;
  logic        [             1:0] cmt_sol_rd_buf;
  logic        [       WordW-1:0] cmt_sol_rd_word;
  logic        [    NumBanks-1:0] sol_cmt_rd_bits;
  logic                           sch_cmt_start_valid;
  logic                           sch_cmt_start_ready;
  job_t                           sch_cmt_start_job;
  dec_sum_t                       sch_cmt_start_sum;
  logic        [             1:0] sch_cmt_start_sol;
  logic                           cmt_sch_done;


  // UNITS
  lbv_regs #(
      .NumCtx      (NumCtx),
      .SlotWords   (SlotWords),
      .NumRecords  (NumRecords),
      .MechEntries (MechEntries),
      .ObsEntries  (ObsEntries),
      .BndEntries  (BndEntries),
      .SchedEntries(SchedEntries),
      .NumSchedules(NumSchedules),
      .HasRelay    (HasRelay),
      .HasHeat     (HasHeat),
      .HasCorr     (HasCorr)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .irq                     (irq),
      .regs_all_cfg            (regs_all_cfg),
      .regs_all_tmpl           (regs_all_tmpl),
      .regs_eng_alpha          (regs_eng_alpha),
      .regs_eng_beta           (regs_eng_beta),
      .regs_cmt_corr_out       (regs_cmt_corr_out),
      .regs_eng_relay_enable   (regs_eng_relay_enable),
      .regs_eng_relay_legs     (regs_eng_relay_legs),
      .regs_eng_relay_solutions(regs_eng_relay_solutions),
      .regs_eng_osd_enable     (regs_eng_osd_enable),
      .regs_eng_osd_grow       (regs_eng_osd_grow),
      .regs_pg_pwl_shift       (regs_pg_pwl_shift),
      .regs_all_tbl_valid      (regs_all_tbl_valid),
      .regs_all_tbl            (regs_all_tbl),
      .regs_ing_abort          (regs_ing_abort),
      .regs_ing_abort_next     (regs_ing_abort_next),
      .regs_sch_abort          (regs_sch_abort),
      .regs_ing_tbl_bank       (regs_ing_tbl_bank),
      .ing_regs_form_valid     (ing_regs_form_valid),
      .ing_regs_form_bank      (ing_regs_form_bank),
      .sch_regs_win_done_valid (sch_regs_win_done_valid),
      .sch_regs_win_done_bank  (sch_regs_win_done_bank),
      .regs_sch_struct_req     (regs_sch_struct_req),
      .sch_regs_struct_grant   (sch_regs_struct_grant),
      .dq_dma_req_valid        (dq_dma_req_valid),
      .dq_dma_req_ready        (dq_dma_req_ready),
      .dq_dma_req              (dq_dma_req),
      .dma_dq_done_valid       (dma_dq_done_valid),
      .dma_dq_done_error       (dma_dq_done_error),
      .dma_tbl_valid           (dma_tbl_valid),
      .dma_tbl_ready           (dma_tbl_ready),
      .dma_tbl                 (dma_tbl),
      .dma_regs_beat           (dma_regs_beat),
      .ing_regs_status         (ing_regs_status),
      .ing_regs_bad_packet     (ing_regs_bad_packet),
      .eng_regs_events         (eng_regs_events),
      .cmt_regs_events         (cmt_regs_events),
      .sch_regs_events         (sch_regs_events),
      .cmt_regs_parity_count   (cmt_regs_parity_count),
      .pg_regs_parity_valid    (pg_regs_parity_valid),
      .pg_regs_parity_count    (pg_regs_parity_count),
      .pg_regs_parity_entry    (pg_regs_parity_entry),
      .pg_regs_parity_table    (pg_regs_parity_table)
  );

  lbv_dma u_dma (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .dq_dma_req_valid (dq_dma_req_valid),
      .dq_dma_req_ready (dq_dma_req_ready),
      .dq_dma_req       (dq_dma_req),
      .dma_dq_done_valid(dma_dq_done_valid),
      .dma_dq_done_error(dma_dq_done_error),
      .dma_tbl_valid    (dma_tbl_valid),
      .dma_tbl_ready    (dma_tbl_ready),
      .dma_tbl          (dma_tbl),
      .dma_regs_beat    (dma_regs_beat),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready)
  );

  // windows formed ahead of their carry
  logic [NumCtx-1:0][SeqW-1:0] ing_sch_carry_seq;

  lbv_ingest #(
      .NumCtx(NumCtx)
  ) u_ingest (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .s_axis_syn_tvalid  (s_axis_syn_tvalid),
      .s_axis_syn_tready  (s_axis_syn_tready),
      .s_axis_syn_tdata   (s_axis_syn_tdata),
      .s_axis_syn_tlast   (s_axis_syn_tlast),
      .regs_ing_cfg       (regs_all_cfg),
      .regs_ing_abort     (regs_ing_abort),
      .regs_ing_abort_next(regs_ing_abort_next),
      .regs_ing_tbl_bank  (regs_ing_tbl_bank),
      .ing_sch_job_valid  (ing_sch_job_valid),
      .ing_sch_job_ready  (ing_sch_job_ready),
      .ing_sch_job        (ing_sch_job),
      .ing_sch_carry_wait (ing_sch_carry_wait),
      .ing_sch_carry_seq  (ing_sch_carry_seq),
      .eng_ing_rd_valid   (eng_ing_rd_valid),
      .eng_ing_rd_ready   (eng_ing_rd_ready),
      .eng_ing_rd_ctx     (eng_ing_rd_ctx),
      .eng_ing_rd_addr    (eng_ing_rd_addr),
      .ing_eng_rd_valid   (ing_eng_rd_valid),
      .ing_eng_rd_data    (ing_eng_rd_data),
      .sch_ing_free_valid (sch_ing_free_valid),
      .sch_ing_free       (sch_ing_free),
      .cmt_ing_carry_valid(cmt_ing_carry_valid),
      .cmt_ing_carry_ready(cmt_ing_carry_ready),
      .cmt_ing_carry      (cmt_ing_carry),
      .ing_regs_status    (ing_regs_status),
      .ing_regs_bad_packet(ing_regs_bad_packet),
      .ing_regs_form_valid(ing_regs_form_valid),
      .ing_regs_form_bank (ing_regs_form_bank)
  );

  lbv_sched #(
      .NumCtx(NumCtx)
  ) u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .ing_sch_job_valid      (ing_sch_job_valid),
      .ing_sch_job_ready      (ing_sch_job_ready),
      .ing_sch_job            (ing_sch_job),
      .ing_sch_carry_wait     (ing_sch_carry_wait),
      .ing_sch_carry_seq      (ing_sch_carry_seq),
      .regs_sch_abort         (regs_sch_abort),
      .regs_sch_struct_req    (regs_sch_struct_req),
      .sch_regs_struct_grant  (sch_regs_struct_grant),
      .sch_regs_win_done_valid(sch_regs_win_done_valid),
      .sch_regs_win_done_bank (sch_regs_win_done_bank),
      .sch_pg_start_valid     (sch_pg_start_valid),
      .sch_pg_start_ready     (sch_pg_start_ready),
      .sch_pg_start_job       (sch_pg_start_job),
      .sch_pg_start_half      (sch_pg_start_half),
      .pg_sch_done            (pg_sch_done),
      .pg_sch_done_parity     (pg_sch_done_parity),
      .sch_eng_load_valid     (sch_eng_load_valid),
      .sch_eng_load_ready     (sch_eng_load_ready),
      .sch_eng_load_job       (sch_eng_load_job),
      .sch_eng_load_buf       (sch_eng_load_buf),
      .sch_eng_load_hold      (sch_eng_load_hold),
      .sch_eng_load_cancel    (sch_eng_load_cancel),
      .eng_sch_loaded         (eng_sch_loaded),
      .sch_eng_start_valid    (sch_eng_start_valid),
      .sch_eng_start_ready    (sch_eng_start_ready),
      .sch_eng_start_job      (sch_eng_start_job),
      .sch_eng_start_half     (sch_eng_start_half),
      .sch_eng_start_buf      (sch_eng_start_buf),
      .sch_eng_start_sol      (sch_eng_start_sol),
      .eng_sch_done_valid     (eng_sch_done_valid),
      .eng_sch_done_sum       (eng_sch_done_sum),
      .sch_cmt_start_valid    (sch_cmt_start_valid),
      .sch_cmt_start_ready    (sch_cmt_start_ready),
      .sch_cmt_start_job      (sch_cmt_start_job),
      .sch_cmt_start_sum      (sch_cmt_start_sum),
      .sch_cmt_start_sol      (sch_cmt_start_sol),
      .cmt_sch_done           (cmt_sch_done),
      .sch_ing_free_valid     (sch_ing_free_valid),
      .sch_ing_free           (sch_ing_free),
      .sch_regs_events        (sch_regs_events)
  );

  lbv_prior_gen #(
      .NumCtx      (NumCtx),
      .SlotWords   (SlotWords),
      .MechEntries (MechEntries),
      .SchedEntries(SchedEntries),
      .NumSchedules(NumSchedules),
      .HasHeat     (HasHeat)
  ) u_prior_gen (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .sch_pg_start_valid  (sch_pg_start_valid),
      .sch_pg_start_ready  (sch_pg_start_ready),
      .sch_pg_start_job    (sch_pg_start_job),
      .sch_pg_start_half   (sch_pg_start_half),
      .pg_sch_done         (pg_sch_done),
      .pg_sch_done_parity  (pg_sch_done_parity),
      .regs_pg_cfg         (regs_all_cfg),
      .regs_pg_tmpl        (regs_all_tmpl),
      .regs_pg_pwl_shift   (regs_pg_pwl_shift),
      .regs_all_tbl_valid  (regs_all_tbl_valid),
      .regs_all_tbl        (regs_all_tbl),
      .eng_pg_rd_en        (eng_pg_rd_en),
      .eng_pg_rd_half      (eng_pg_rd_half),
      .eng_pg_rd_word      (eng_pg_rd_word),
      .pg_eng_rd_prior     (pg_eng_rd_prior),
      .pg_regs_parity_valid(pg_regs_parity_valid),
      .pg_regs_parity_count(pg_regs_parity_count),
      .pg_regs_parity_entry(pg_regs_parity_entry),
      .pg_regs_parity_table(pg_regs_parity_table)
  );

  lbv_bp_engine #(
      .NumCtx    (NumCtx),
      .SlotWords (SlotWords),
      .CsWords   (CsWords),
      .NumRecords(NumRecords),
      .HasRelay  (HasRelay)
  ) u_bp_engine (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .regs_all_tbl_valid      (regs_all_tbl_valid),
      .regs_all_tbl            (regs_all_tbl),
      .regs_eng_cfg            (regs_all_cfg),
      .regs_eng_tmpl           (regs_all_tmpl),
      .regs_eng_alpha          (regs_eng_alpha),
      .regs_eng_beta           (regs_eng_beta),
      .regs_eng_relay_enable   (regs_eng_relay_enable),
      .regs_eng_relay_legs     (regs_eng_relay_legs),
      .regs_eng_relay_solutions(regs_eng_relay_solutions),
      .regs_eng_osd_enable     (regs_eng_osd_enable),
      .regs_eng_osd_grow       (regs_eng_osd_grow),
      .sch_eng_load_valid      (sch_eng_load_valid),
      .sch_eng_load_ready      (sch_eng_load_ready),
      .sch_eng_load_job        (sch_eng_load_job),
      .sch_eng_load_buf        (sch_eng_load_buf),
      .sch_eng_load_hold       (sch_eng_load_hold),
      .sch_eng_load_cancel     (sch_eng_load_cancel),
      .eng_sch_loaded          (eng_sch_loaded),
      .eng_ing_rd_valid        (eng_ing_rd_valid),
      .eng_ing_rd_ready        (eng_ing_rd_ready),
      .eng_ing_rd_ctx          (eng_ing_rd_ctx),
      .eng_ing_rd_addr         (eng_ing_rd_addr),
      .ing_eng_rd_valid        (ing_eng_rd_valid),
      .ing_eng_rd_data         (ing_eng_rd_data),
      .sch_eng_start_valid     (sch_eng_start_valid),
      .sch_eng_start_ready     (sch_eng_start_ready),
      .sch_eng_start_job       (sch_eng_start_job),
      .sch_eng_start_half      (sch_eng_start_half),
      .sch_eng_start_buf       (sch_eng_start_buf),
      .sch_eng_start_sol       (sch_eng_start_sol),
      .eng_sch_done_valid      (eng_sch_done_valid),
      .eng_sch_done_sum        (eng_sch_done_sum),
      .eng_pg_rd_en            (eng_pg_rd_en),
      .eng_pg_rd_half          (eng_pg_rd_half),
      .eng_pg_rd_word          (eng_pg_rd_word),
      .pg_eng_rd_prior         (pg_eng_rd_prior),
      .eng_sol_wr_en           (eng_sol_wr_en),
      .eng_sol_wr_spare        (eng_sol_wr_spare),
      .eng_sol_wr_buf          (eng_sol_wr_buf),
      .eng_sol_wr_word         (eng_sol_wr_word),
      .eng_sol_wr_bits         (eng_sol_wr_bits),
      .eng_sol_swap_valid      (eng_sol_swap_valid),
      .eng_sol_swap_buf        (eng_sol_swap_buf),
      .eng_regs_events         (eng_regs_events)
  );

  lbv_sol_store #(
      .SlotWords(SlotWords),
      .HasRelay (HasRelay)
  ) u_sol_store (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .eng_sol_wr_en     (eng_sol_wr_en),
      .eng_sol_wr_spare  (eng_sol_wr_spare),
      .eng_sol_wr_buf    (eng_sol_wr_buf),
      .eng_sol_wr_word   (eng_sol_wr_word),
      .eng_sol_wr_bits   (eng_sol_wr_bits),
      .eng_sol_swap_valid(eng_sol_swap_valid),
      .eng_sol_swap_buf  (eng_sol_swap_buf),
      .cmt_sol_rd_en     (cmt_sol_rd_en),
      .cmt_sol_rd_buf    (cmt_sol_rd_buf),
      .cmt_sol_rd_word   (cmt_sol_rd_word),
      .sol_cmt_rd_bits   (sol_cmt_rd_bits)
  );

  lbv_commit #(
      .NumCtx     (NumCtx),
      .SlotWords  (SlotWords),
      .MechEntries(MechEntries),
      .ObsEntries (ObsEntries),
      .BndEntries (BndEntries),
      .HasCorr    (HasCorr)
  ) u_commit (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .sch_cmt_start_valid  (sch_cmt_start_valid),
      .sch_cmt_start_ready  (sch_cmt_start_ready),
      .sch_cmt_start_job    (sch_cmt_start_job),
      .sch_cmt_start_sum    (sch_cmt_start_sum),
      .sch_cmt_start_sol    (sch_cmt_start_sol),
      .cmt_sch_done         (cmt_sch_done),
      .regs_cmt_cfg         (regs_all_cfg),
      .regs_cmt_tmpl        (regs_all_tmpl),
      .regs_cmt_corr_out    (regs_cmt_corr_out),
      .regs_all_tbl_valid   (regs_all_tbl_valid),
      .regs_all_tbl         (regs_all_tbl),
      .cmt_sol_rd_en        (cmt_sol_rd_en),
      .cmt_sol_rd_buf       (cmt_sol_rd_buf),
      .cmt_sol_rd_word      (cmt_sol_rd_word),
      .sol_cmt_rd_bits      (sol_cmt_rd_bits),
      .cmt_ing_carry_valid  (cmt_ing_carry_valid),
      .cmt_ing_carry_ready  (cmt_ing_carry_ready),
      .cmt_ing_carry        (cmt_ing_carry),
      .m_axis_res_tvalid    (m_axis_res_tvalid),
      .m_axis_res_tready    (m_axis_res_tready),
      .m_axis_res_tdata     (m_axis_res_tdata),
      .m_axis_res_tlast     (m_axis_res_tlast),
      .cmt_regs_events      (cmt_regs_events),
      .cmt_regs_parity_count(cmt_regs_parity_count)
  );

endmodule
