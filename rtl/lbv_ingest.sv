// Syndrome ingest and window assembler.
module lbv_ingest
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // ready outputs are gated by the reset itself
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic        s_axis_syn_tvalid,
    output logic        s_axis_syn_tready,
    input  logic [63:0] s_axis_syn_tdata,
    input  logic        s_axis_syn_tlast,

    input ctx_cfg_t [NumCtx-1:0] regs_ing_cfg,
    input logic     [NumCtx-1:0] regs_ing_abort,
    input logic                  regs_ing_abort_next,
    input logic     [NumCtx-1:0] regs_ing_tbl_bank,

    output logic                        ing_sch_job_valid,
    input  logic                        ing_sch_job_ready,
    output job_t                        ing_sch_job,
    output logic [NumCtx-1:0]           ing_sch_carry_wait,
    output logic [NumCtx-1:0][SeqW-1:0] ing_sch_carry_seq,

    input  logic                 eng_ing_rd_valid,
    output logic                 eng_ing_rd_ready,
    input  logic [     CtxW-1:0] eng_ing_rd_ctx,
    input  logic [RingAddrW-1:0] eng_ing_rd_addr,
    output logic                 ing_eng_rd_valid,
    output logic [         63:0] ing_eng_rd_data,

    input logic       sch_ing_free_valid,
    input ring_free_t sch_ing_free,

    input  logic   cmt_ing_carry_valid,
    output logic   cmt_ing_carry_ready,
    input  carry_t cmt_ing_carry,

    output ctx_status_t [NumCtx-1:0] ing_regs_status,
    output logic                     ing_regs_bad_packet,
    output logic                     ing_regs_form_valid,
    output logic                     ing_regs_form_bank
);

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  // CYCLE COUNTER
  logic [DeadlineW-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // PARSER TO RING WRITER
  logic                                            parse_ring_evt_valid;
  logic                                            ring_parse_evt_pop;
  ing_evt_t                                        parse_ring_evt;
  logic                                            ring_parse_stage_rd_en;
  logic       [                  3:0]              ring_parse_stage_rd_addr;
  logic       [                 63:0]              parse_ring_stage_rd_data;

  logic       [           NumCtx-1:0]              parse_ing_open;
  logic       [           NumCtx-1:0][ RoundW-1:0] parse_ing_expected;
  logic       [           NumCtx-1:0][        2:0] parse_ing_last_error;
  logic       [           NumCtx-1:0][ExpTagW-1:0] parse_ing_tag;
  logic       [           NumCtx-1:0]              win_parse_exp_done;
  logic       [           NumCtx-1:0]              parse_ring_abort_live;

  // RING WRITER TO WINDOW STATE
  logic                                            ring_win_round_valid;
  logic                                            ring_win_trunc_valid;
  logic                                            ring_win_abort_valid;
  logic       [          CtxIdxW-1:0]              ring_win_evt_ctx;
  logic                                            ring_win_round_first;
  logic                                            ring_win_round_final;
  logic       [          ExpTagW-1:0]              ring_win_round_tag;
  logic       [        RingAddrW-1:0]              ring_win_round_base;
  logic       [        RingAddrW-1:0]              ring_win_round_slot;
  logic       [             BprW-1:0]              ring_win_round_bpr;
  logic       [        RoundCntW-1:0]              ring_win_round_rounds;
  logic       [        RoundCntW-1:0]              ring_win_round_commit;
  logic                                            ring_win_carry_done_valid;
  logic       [          CtxIdxW-1:0]              ring_win_carry_done_ctx;
  logic       [          CtxIdxW-1:0]              ring_win_qry_ctx;
  logic       [          ExpTagW-1:0]              ring_win_qry_tag;
  logic       [           RoundW-1:0]              ring_win_qry_round;
  logic       [                  2:1][ RoundW-1:0] ring_win_qry_round_back;
  logic                                            win_ring_qry_live;
  logic                                            win_ring_qry_in_range;
  logic                                            win_ring_qry_present;
  logic                                            win_ring_qry_ended;
  logic                                            ring_win_qry_hold;
  logic                                            win_ring_qry_fresh;
  logic       [        RingAddrW-1:0]              win_ring_qry_beat;
  logic       [             BprW-1:0]              win_ring_qry_bpr;

  logic                                            ring_issue_info_wr_en;
  logic       [CtxIdxW+RingAddrW-1:0]              ring_issue_info_wr_addr;
  logic       [           SchedW-1:0]              ring_issue_info_wr_sched;
  logic       [        DeadlineW-1:0]              ring_issue_info_wr_stamp;

  // WINDOW STATE TO JOB BUILDER
  logic       [           NumCtx-1:0]              win_issue_ready;
  logic       [          CtxIdxW-1:0]              issue_win_take_ctx;
  logic       [           NumCtx-1:0]              issue_win_take_hot;
  logic       [          ExpTagW-1:0]              win_issue_tag;
  logic       [             SeqW-1:0]              win_issue_seq;
  logic       [           RoundW-1:0]              win_issue_start;
  logic       [        RoundCntW-1:0]              win_issue_rounds;
  logic       [        RoundCntW-1:0]              win_issue_commit;
  logic       [        RingAddrW-1:0]              win_issue_base;
  logic       [        RingAddrW-1:0]              win_issue_slot;
  logic       [             BprW-1:0]              win_issue_bpr;
  job_flags_t                                      win_issue_flags;
  logic                                            win_issue_bank;
  logic       [           NumCtx-1:0][   SeqW-1:0] win_ing_seq;

  lbv_ingest_parse #(
      .NumCtx(NumCtx)
  ) u_parse (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ing_cycle               (cycle_q),
      .s_axis_syn_tvalid       (s_axis_syn_tvalid),
      .s_axis_syn_tready       (s_axis_syn_tready),
      .s_axis_syn_tdata        (s_axis_syn_tdata),
      .s_axis_syn_tlast        (s_axis_syn_tlast),
      .regs_ing_cfg            (regs_ing_cfg),
      .regs_ing_abort          (regs_ing_abort),
      .regs_ing_abort_next     (regs_ing_abort_next),
      .win_parse_exp_done      (win_parse_exp_done),
      .parse_ring_evt_valid    (parse_ring_evt_valid),
      .ring_parse_evt_pop      (ring_parse_evt_pop),
      .parse_ring_evt          (parse_ring_evt),
      .parse_ring_abort_live   (parse_ring_abort_live),
      .ring_parse_stage_rd_en  (ring_parse_stage_rd_en),
      .ring_parse_stage_rd_addr(ring_parse_stage_rd_addr),
      .parse_ring_stage_rd_data(parse_ring_stage_rd_data),
      .parse_ing_open          (parse_ing_open),
      .parse_ing_expected      (parse_ing_expected),
      .parse_ing_last_error    (parse_ing_last_error),
      .parse_ing_tag           (parse_ing_tag),
      .parse_ing_bad_packet    (ing_regs_bad_packet)
  );

  lbv_ingest_ring #(
      .NumCtx(NumCtx)
  ) u_ring (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .parse_ring_evt_valid     (parse_ring_evt_valid),
      .ring_parse_evt_pop       (ring_parse_evt_pop),
      .parse_ring_evt           (parse_ring_evt),
      .parse_ring_abort_live    (parse_ring_abort_live),
      .ring_parse_stage_rd_en   (ring_parse_stage_rd_en),
      .ring_parse_stage_rd_addr (ring_parse_stage_rd_addr),
      .parse_ring_stage_rd_data (parse_ring_stage_rd_data),
      .cmt_ing_carry_valid      (cmt_ing_carry_valid),
      .cmt_ing_carry_ready      (cmt_ing_carry_ready),
      .cmt_ing_carry            (cmt_ing_carry),
      .sch_ing_free_valid       (sch_ing_free_valid),
      .sch_ing_free             (sch_ing_free),
      .eng_ing_rd_valid         (eng_ing_rd_valid),
      .eng_ing_rd_ready         (eng_ing_rd_ready),
      .eng_ing_rd_ctx           (eng_ing_rd_ctx),
      .eng_ing_rd_addr          (eng_ing_rd_addr),
      .ing_eng_rd_valid         (ing_eng_rd_valid),
      .ing_eng_rd_data          (ing_eng_rd_data),
      .ring_win_round_valid     (ring_win_round_valid),
      .ring_win_trunc_valid     (ring_win_trunc_valid),
      .ring_win_abort_valid     (ring_win_abort_valid),
      .ring_win_evt_ctx         (ring_win_evt_ctx),
      .ring_win_round_first     (ring_win_round_first),
      .ring_win_round_final     (ring_win_round_final),
      .ring_win_round_tag       (ring_win_round_tag),
      .ring_win_round_base      (ring_win_round_base),
      .ring_win_round_slot      (ring_win_round_slot),
      .ring_win_round_bpr       (ring_win_round_bpr),
      .ring_win_round_rounds    (ring_win_round_rounds),
      .ring_win_round_commit    (ring_win_round_commit),
      .ring_win_carry_done_valid(ring_win_carry_done_valid),
      .ring_win_carry_done_ctx  (ring_win_carry_done_ctx),
      .ring_win_qry_ctx         (ring_win_qry_ctx),
      .ring_win_qry_tag         (ring_win_qry_tag),
      .ring_win_qry_round       (ring_win_qry_round),
      .ring_win_qry_round_back  (ring_win_qry_round_back),
      .win_ring_qry_live        (win_ring_qry_live),
      .win_ring_qry_in_range    (win_ring_qry_in_range),
      .win_ring_qry_present     (win_ring_qry_present),
      .win_ring_qry_ended       (win_ring_qry_ended),
      .ring_win_qry_hold        (ring_win_qry_hold),
      .win_ring_qry_fresh       (win_ring_qry_fresh),
      .win_ring_qry_beat        (win_ring_qry_beat),
      .win_ring_qry_bpr         (win_ring_qry_bpr),
      .ring_issue_info_wr_en    (ring_issue_info_wr_en),
      .ring_issue_info_wr_addr  (ring_issue_info_wr_addr),
      .ring_issue_info_wr_sched (ring_issue_info_wr_sched),
      .ring_issue_info_wr_stamp (ring_issue_info_wr_stamp)
  );

  lbv_ingest_window #(
      .NumCtx(NumCtx)
  ) u_window (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_ing_abort           (regs_ing_abort),
      .regs_ing_tbl_bank        (regs_ing_tbl_bank),
      .parse_win_abort_live     (parse_ring_abort_live),
      .ring_win_round_valid     (ring_win_round_valid),
      .ring_win_trunc_valid     (ring_win_trunc_valid),
      .ring_win_abort_valid     (ring_win_abort_valid),
      .ring_win_evt_ctx         (ring_win_evt_ctx),
      .ring_win_round_first     (ring_win_round_first),
      .ring_win_round_final     (ring_win_round_final),
      .ring_win_round_tag       (ring_win_round_tag),
      .ring_win_round_base      (ring_win_round_base),
      .ring_win_round_slot      (ring_win_round_slot),
      .ring_win_round_bpr       (ring_win_round_bpr),
      .ring_win_round_rounds    (ring_win_round_rounds),
      .ring_win_round_commit    (ring_win_round_commit),
      .ring_win_carry_done_valid(ring_win_carry_done_valid),
      .ring_win_carry_done_ctx  (ring_win_carry_done_ctx),
      .ring_win_qry_ctx         (ring_win_qry_ctx),
      .ring_win_qry_tag         (ring_win_qry_tag),
      .ring_win_qry_round       (ring_win_qry_round),
      .ring_win_qry_round_back  (ring_win_qry_round_back),
      .win_ring_qry_live        (win_ring_qry_live),
      .win_ring_qry_in_range    (win_ring_qry_in_range),
      .win_ring_qry_present     (win_ring_qry_present),
      .win_ring_qry_ended       (win_ring_qry_ended),
      .ring_win_qry_hold        (ring_win_qry_hold),
      .win_ring_qry_fresh       (win_ring_qry_fresh),
      .win_ring_qry_beat        (win_ring_qry_beat),
      .win_ring_qry_bpr         (win_ring_qry_bpr),
      .win_issue_ready          (win_issue_ready),
      .issue_win_take_ctx       (issue_win_take_ctx),
      .issue_win_take_hot       (issue_win_take_hot),
      .win_issue_tag            (win_issue_tag),
      .win_issue_seq            (win_issue_seq),
      .win_issue_start          (win_issue_start),
      .win_issue_rounds         (win_issue_rounds),
      .win_issue_commit         (win_issue_commit),
      .win_issue_base           (win_issue_base),
      .win_issue_slot           (win_issue_slot),
      .win_issue_bpr            (win_issue_bpr),
      .win_issue_flags          (win_issue_flags),
      .win_issue_bank           (win_issue_bank),
      .win_ing_form_valid       (ing_regs_form_valid),
      .win_ing_form_bank        (ing_regs_form_bank),
      .win_parse_exp_done       (win_parse_exp_done),
      .win_ing_seq              (win_ing_seq),
      .win_ing_carry_wait       (ing_sch_carry_wait),
      .win_ing_carry_seq        (ing_sch_carry_seq)
  );

  lbv_ingest_issue #(
      .NumCtx(NumCtx)
  ) u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ing_cycle               (cycle_q),
      .regs_ing_cfg            (regs_ing_cfg),
      .regs_ing_abort          (regs_ing_abort),
      .win_issue_ready         (win_issue_ready),
      .issue_win_take_ctx      (issue_win_take_ctx),
      .issue_win_take_hot      (issue_win_take_hot),
      .win_issue_tag           (win_issue_tag),
      .win_issue_seq           (win_issue_seq),
      .win_issue_start         (win_issue_start),
      .win_issue_rounds        (win_issue_rounds),
      .win_issue_commit        (win_issue_commit),
      .win_issue_base          (win_issue_base),
      .win_issue_slot          (win_issue_slot),
      .win_issue_bpr           (win_issue_bpr),
      .win_issue_flags         (win_issue_flags),
      .win_issue_bank          (win_issue_bank),
      .ring_issue_info_wr_en   (ring_issue_info_wr_en),
      .ring_issue_info_wr_addr (ring_issue_info_wr_addr),
      .ring_issue_info_wr_sched(ring_issue_info_wr_sched),
      .ring_issue_info_wr_stamp(ring_issue_info_wr_stamp),
      .ing_sch_job_valid       (ing_sch_job_valid),
      .ing_sch_job_ready       (ing_sch_job_ready),
      .ing_sch_job             (ing_sch_job)
  );

  // STATUS
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ing_regs_status[c].open           = parse_ing_open[c];
      ing_regs_status[c].last_error     = parse_ing_last_error[c];
      ing_regs_status[c].expected_round = parse_ing_expected[c];
      ing_regs_status[c].win_seq        = win_ing_seq[c];
      ing_regs_status[c].exp_tag        = parse_ing_tag[c];
    end
  end

endmodule
