// AXI4-Lite register file: global and context registers, counters and the interrupt.
module lbv_regs
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8,
    parameter int unsigned SlotWords = 160,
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
    /* verilator lint_off SYNCASYNCNET */  // ready outputs are gated by the reset itself
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // AXI4-Lite subordinate
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */  // byte address bits 1:0 are not decoded
    input  logic [15:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    /* verilator lint_off UNUSEDSIGNAL */  // byte strobes are ignored, every write is whole
    input  logic [ 3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */  // byte address bits 1:0 are not decoded
    input  logic [15:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        irq,

    // configuration out
    output ctx_cfg_t  [      NumCtx-1:0] regs_all_cfg,
    output tmpl_dir_t [MaxTemplates-1:0] regs_all_tmpl,
    output logic      [      AlphaW-1:0] regs_eng_alpha,
    output logic      [       BetaW-1:0] regs_eng_beta,
    output logic                         regs_cmt_corr_out,
    output logic                         regs_eng_relay_enable,
    output logic      [        LegW-1:0] regs_eng_relay_legs,
    output logic      [        LegW-1:0] regs_eng_relay_solutions,
    output logic                         regs_eng_osd_enable,
    output logic                         regs_eng_osd_grow,
    output logic      [             3:0] regs_pg_pwl_shift,
    output logic                         regs_all_tbl_valid,
    output tbl_wr_t                      regs_all_tbl,
    output logic      [      NumCtx-1:0] regs_ing_abort,
    output logic                         regs_ing_abort_next,
    output logic      [      NumCtx-1:0] regs_sch_abort,

    // table banks and structural update
    output logic [NumCtx-1:0] regs_ing_tbl_bank,
    input  logic              ing_regs_form_valid,
    input  logic              ing_regs_form_bank,
    input  logic              sch_regs_win_done_valid,
    input  logic              sch_regs_win_done_bank,
    output logic              regs_sch_struct_req,
    input  logic              sch_regs_struct_grant,

    // descriptor loads
    output logic     dq_dma_req_valid,
    input  logic     dq_dma_req_ready,
    output dma_req_t dq_dma_req,
    input  logic     dma_dq_done_valid,
    input  logic     dma_dq_done_error,
    input  logic     dma_tbl_valid,
    output logic     dma_tbl_ready,
    input  tbl_wr_t  dma_tbl,
    input  logic     dma_regs_beat,

    // status and events in
    input ctx_status_t [NumCtx-1:0] ing_regs_status,
    input logic                     ing_regs_bad_packet,
    input events_t                  eng_regs_events,
    input events_t                  cmt_regs_events,
    input events_t                  sch_regs_events,
    input logic        [       1:0] cmt_regs_parity_count,
    input logic                     pg_regs_parity_valid,
    input logic        [       2:0] pg_regs_parity_count,
    input logic        [      15:0] pg_regs_parity_entry,
    input tbl_id_e                  pg_regs_parity_table
);

  // REGISTER MAP
  localparam logic [13:0] AddrId = 14'h000;
  localparam logic [13:0] AddrBuild = 14'h001;
  localparam logic [13:0] AddrCtrl = 14'h002;
  localparam logic [13:0] AddrAlphaBeta = 14'h003;
  localparam logic [13:0] AddrIrqStatus = 14'h004;
  localparam logic [13:0] AddrIrqEnable = 14'h005;
  localparam logic [13:0] AddrRelay = 14'h006;
  localparam logic [13:0] AddrPwlShift = 14'h007;
  localparam logic [13:0] AddrTblSel = 14'h008;
  localparam logic [13:0] AddrTblEntry = 14'h009;
  localparam logic [13:0] AddrTblWord = 14'h00A;
  localparam logic [13:0] AddrTblErr = 14'h00C;
  localparam logic [13:0] AddrGStatus = 14'h00D;
  localparam logic [13:0] AddrVersion = 14'h00E;
  localparam logic [13:0] AddrOsd = 14'h00F;
  localparam logic [13:0] AddrCountBase = 14'h010;  // RESULTS, first of the counters
  localparam logic [13:0] AddrDesc0 = 14'h020;
  localparam logic [13:0] AddrDesc1 = 14'h021;
  localparam logic [13:0] AddrDesc2 = 14'h022;
  localparam logic [13:0] AddrDescDone = 14'h024;
  localparam logic [13:0] AddrOsdCountBase = 14'h028;  // OSD_WINDOWS, first of the post-processor counters
  localparam logic [13:0] AddrCtxBase = 14'h040;  // context registers, 16 words each

  localparam logic [3:0] CtxCfg0 = 4'd0;
  localparam logic [3:0] CtxCfg1 = 4'd1;
  localparam logic [3:0] CtxBudget = 4'd2;
  localparam logic [3:0] CtxPosMap0 = 4'd3;
  localparam logic [3:0] CtxPosMap1 = 4'd4;
  localparam logic [3:0] CtxPosMap2 = 4'd5;
  localparam logic [3:0] CtxCmd = 4'd6;
  localparam logic [3:0] CtxStatus = 4'd7;
  localparam logic [3:0] CtxSeq = 4'd8;
  localparam logic [3:0] CtxTblBank = 4'd9;
  localparam int unsigned PosMap2W = NumPositions * TmplW - 64;

  localparam logic [31:0] IdValue = 32'h4C42_5044;
  localparam logic [31:0] VersionValue = 32'h0001_0100;  // release 1.1.0
  localparam logic [31:0] BuildValue = {
    8'd0, 16'(SlotWords), 4'(NumCtx - 1), 1'b1, 1'(HasCorr), 1'(HasHeat), 1'(HasRelay)
  };

  localparam int unsigned IrqW = 8;
  localparam int unsigned IrqIngest = 0;
  localparam int unsigned IrqParity = 1;
  localparam int unsigned IrqGraph = 2;
  localparam int unsigned IrqRefused = 3;
  localparam int unsigned IrqConfig = 4;
  localparam int unsigned IrqDmaError = 5;
  localparam int unsigned IrqDescDone = 6;
  localparam int unsigned IrqDescFull = 7;
  localparam int unsigned DescCountW = $clog2(DescDepth + 1);

  localparam int unsigned CtxSelW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  typedef enum logic [4:0] {
    CntResults      = 5'd0,
    CntBadPackets   = 5'd1,
    CntDecodeCycles = 5'd2,
    CntRecords      = 5'd3,
    CntEdges        = 5'd4,
    CntStalls       = 5'd5,
    CntIdlePrior    = 5'd6,
    CntIdleIngest   = 5'd7,
    CntIdleCarry    = 5'd8,
    CntFirstPrior   = 5'd9,
    CntWindows      = 5'd10,
    CntIterations   = 5'd11,
    CntLegs         = 5'd12,
    CntUnconverged  = 5'd13,
    CntDmaBeats     = 5'd14,
    CntOsdWindows   = 5'd15,
    CntOsdSolved    = 5'd16,
    CntOsdOverflow  = 5'd17,
    CntOsdFailed    = 5'd18,
    CntOsdCycles    = 5'd19
  } counter_e;
  localparam int unsigned NumMainCounters = 15;  // RESULTS to DMA_BEATS
  localparam int unsigned NumOsdCounters = 5;  // OSD_WINDOWS to OSD_CYCLES
  localparam int unsigned NumCounters = NumMainCounters + NumOsdCounters;

  typedef struct packed {
    logic                 enable;
    logic [RoundCntW-1:0] rounds;
    logic [RoundCntW-1:0] commit;
    logic [1:0]           phases;
    logic [9:0]           dets;
    logic [IterW-1:0]     max_iter;
    logic [31:0]          budget;
    logic [31:0]          pos_map0;
    logic [31:0]          pos_map1;
    logic [PosMap2W-1:0]  pos_map2;
    logic                 config_error;
  } ctx_reg_t;

  function automatic logic config_valid(input logic [RoundCntW-1:0] rounds,
                                        input logic [RoundCntW-1:0] commit, input logic [9:0] dets,
                                        input logic [1:0] phases, input logic [IterW-1:0] max_iter);
    logic [10:0] ring_beats;
    ring_beats = 11'(rounds) * 11'((dets + 10'd63) >> 6);
    return (rounds != '0) && (rounds <= RoundCntW'(MaxRounds)) && (commit != '0) &&
        (commit <= rounds) && (dets != '0) && (dets <= 10'(MaxDetPerRound)) &&
        (ring_beats <= 11'(RingBeats / 2)) && ((phases == 2'd2) || (phases == 2'd3)) &&
        (max_iter != '0);
  endfunction

  // WRITE ADDRESS AND DATA HOLDING
  logic        aw_held_q;
  logic [13:0] aw_addr_q;
  logic        w_held_q;
  logic [31:0] w_data_q;
  logic        b_valid_q;
  logic        aw_take;
  logic        w_take;
  logic        wr_fire;

  assign s_axil_awready = rst_n && !aw_held_q && !b_valid_q;
  assign s_axil_wready = rst_n && !w_held_q && !b_valid_q;
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign wr_fire = aw_held_q && w_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (aw_take || wr_fire) begin
      aw_held_q <= aw_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (w_take || wr_fire) begin
      w_held_q <= w_take;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr[15:2];
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      w_data_q <= s_axil_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (wr_fire || (s_axil_bvalid && s_axil_bready)) begin
      b_valid_q <= wr_fire;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = 2'b00;

  // WRITE DECODE
  logic               wr_global;
  logic               wr_ctx_any;
  logic [        3:0] wr_ctx_reg;
  logic [        3:0] wr_ctx_index;
  logic [CtxSelW-1:0] wr_ctx;

  assign wr_global = wr_fire && (aw_addr_q[13:6] == 8'd0);
  assign wr_ctx_index = aw_addr_q[7:4] - AddrCtxBase[7:4];
  assign wr_ctx_any = wr_fire && (aw_addr_q[13:8] == '0) && (aw_addr_q[7:4] >= AddrCtxBase[7:4]) &&
      (wr_ctx_index < 4'(NumCtx));
  assign wr_ctx_reg = aw_addr_q[3:0];
  assign wr_ctx = CtxSelW'(wr_ctx_index);


  // GLOBAL CONFIGURATION
  logic              corr_out_q;
  logic              struct_update_q;
  logic [AlphaW-1:0] alpha_q;
  logic [ BetaW-1:0] beta_q;
  logic [  IrqW-1:0] irq_enable_q;
  logic [  LegW-1:0] relay_legs_q;
  logic [  LegW-1:0] relay_solutions_q;
  logic              relay_enable_q;
  logic [       3:0] pwl_shift_q;
  logic              osd_enable_q;
  logic              osd_grow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_out_q      <= 1'b0;
      struct_update_q <= 1'b0;
    end else if (wr_global && (aw_addr_q == AddrCtrl)) begin
      corr_out_q      <= w_data_q[0];
      struct_update_q <= w_data_q[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_q <= AlphaW'(12);
      beta_q  <= '0;
    end else if (wr_global && (aw_addr_q == AddrAlphaBeta)) begin
      alpha_q <= w_data_q[AlphaW-1:0];
      beta_q  <= w_data_q[8+:BetaW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_global && (aw_addr_q == AddrIrqEnable)) begin
      irq_enable_q <= w_data_q[IrqW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relay_legs_q      <= LegW'(4);
      relay_solutions_q <= LegW'(1);
      relay_enable_q    <= 1'b1;
    end else if (wr_global && (aw_addr_q == AddrRelay)) begin
      relay_legs_q      <= w_data_q[2:0];
      relay_solutions_q <= w_data_q[6:4];
      relay_enable_q    <= w_data_q[8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwl_shift_q <= '0;
    end else if (wr_global && (aw_addr_q == AddrPwlShift)) begin
      pwl_shift_q <= w_data_q[3:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osd_enable_q <= 1'b0;
      osd_grow_q   <= 1'b0;
    end else if (wr_global && (aw_addr_q == AddrOsd)) begin
      osd_enable_q <= w_data_q[0];
      osd_grow_q   <= w_data_q[1];
    end
  end

  assign regs_cmt_corr_out = corr_out_q;
  assign regs_eng_alpha = alpha_q;
  assign regs_eng_beta = beta_q;
  // Legs above 4 run as 4, and zero solutions wanted as one.
  assign regs_eng_relay_legs = (relay_legs_q > LegW'(MaxLegs - 1)) ? LegW'(MaxLegs - 1) : relay_legs_q;
  assign regs_eng_relay_solutions = (relay_solutions_q == '0) ? LegW'(1) : relay_solutions_q;
  assign regs_eng_relay_enable = relay_enable_q;
  assign regs_pg_pwl_shift = pwl_shift_q;
  assign regs_eng_osd_enable = osd_enable_q;
  assign regs_eng_osd_grow = osd_grow_q;

  // CONTEXT REGISTERS
  ctx_reg_t [NumCtx-1:0] ctx_q;
  logic     [NumCtx-1:0] ctx_refused;
  logic     [NumCtx-1:0] abort_q;
  logic     [NumCtx-1:0] abort_next;  // reaches abort_q next cycle

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic                     sel;
    logic                     locked;
    logic                     enable_bit;
    logic     [RoundCntW-1:0] rounds_new;
    logic     [RoundCntW-1:0] commit_new;
    logic     [          1:0] phases_new;
    logic                     enable_request;
    logic                     enable_ok;
    logic                     disable_request;
    logic                     abort_request;
    ctx_reg_t                 next;

    assign sel = wr_ctx_any && (wr_ctx == CtxSelW'(c));
    assign locked = ctx_q[c].enable;
    assign enable_bit = w_data_q[0];
    assign rounds_new = w_data_q[8+:RoundCntW];
    assign commit_new = w_data_q[16+:RoundCntW];
    assign phases_new = w_data_q[25:24];

    // The enable check uses the fields of this very write, so W, C and P can be set with the enable bit.
    assign enable_request = sel && (wr_ctx_reg == CtxCfg0) && !locked && enable_bit;
    assign enable_ok = config_valid(
        rounds_new, commit_new, ctx_q[c].dets, phases_new, ctx_q[c].max_iter
    );
    assign disable_request = sel && (wr_ctx_reg == CtxCfg0) && locked && !enable_bit;
    assign abort_request = (sel && (wr_ctx_reg == CtxCmd) && w_data_q[0]) || disable_request;
    assign ctx_refused[c] = enable_request && !enable_ok;
    assign abort_next[c] = abort_request;

    always_comb begin
      next = ctx_q[c];
      if (sel && !locked) begin
        case (wr_ctx_reg)
          CtxCfg0: begin
            next.rounds = rounds_new;
            next.commit = commit_new;
            next.phases = phases_new;
            next.enable = enable_request && enable_ok;
            if (enable_request) begin
              next.config_error = !enable_ok;
            end
          end
          CtxCfg1: begin
            next.dets = w_data_q[9:0];
            next.max_iter = w_data_q[16+:IterW];
          end
          CtxBudget: next.budget = w_data_q;
          CtxPosMap0: next.pos_map0 = w_data_q;
          CtxPosMap1: next.pos_map1 = w_data_q;
          CtxPosMap2: next.pos_map2 = w_data_q[PosMap2W-1:0];
          default: next = ctx_q[c];
        endcase
      end
      if (disable_request) begin
        next.enable = 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_q[c] <= '0;
      end else if (sel) begin
        ctx_q[c] <= next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_q[c] <= 1'b0;
      end else if (abort_request || abort_q[c]) begin
        abort_q[c] <= abort_request;
      end
    end

    assign regs_all_cfg[c].enable = ctx_q[c].enable;
    assign regs_all_cfg[c].rounds = ctx_q[c].rounds;
    assign regs_all_cfg[c].commit = ctx_q[c].commit;
    assign regs_all_cfg[c].dets = ctx_q[c].dets;
    assign regs_all_cfg[c].phases = ctx_q[c].phases;
    assign regs_all_cfg[c].max_iter = ctx_q[c].max_iter;
    assign regs_all_cfg[c].budget = DeadlineW'(ctx_q[c].budget);
    assign regs_all_cfg[c].pos_map = {ctx_q[c].pos_map2, ctx_q[c].pos_map1, ctx_q[c].pos_map0};
  end : g_ctx

  assign regs_ing_abort = abort_q;
  assign regs_ing_abort_next = |abort_next;
  assign regs_sch_abort = abort_q;

  // TABLES, BANKS AND PARITY ERRORS
  logic              desc_done_read;
  logic [      31:0] tbl_sel_value;
  logic [      31:0] tbl_entry_value;
  logic [      31:0] tbl_word_value;
  logic [      31:0] tbl_err_value;
  logic [NumCtx-1:0] ctx_enable;
  logic              struct_grant;
  logic              tbl_refused;
  logic              parity_error;
  logic              dq_tbl_load_active;
  logic              dq_tbl_struct_load;
  logic              dq_tbl_swap_valid;
  logic              dq_tbl_swap_bank;
  logic [MaxCtx-1:0] dq_tbl_swap_mask;
  logic [       1:0] tbl_dq_bank_in_use;

  for (genvar c = 0; c < NumCtx; c++) begin : g_enable
    assign ctx_enable[c] = ctx_q[c].enable;
  end : g_enable

  lbv_regs_tables #(
      .NumCtx(NumCtx)
  ) u_tables (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .reg_wr_valid           (wr_global),
      .reg_wr_addr            (aw_addr_q),
      .reg_wr_data            (w_data_q),
      .tbl_sel_value          (tbl_sel_value),
      .tbl_entry_value        (tbl_entry_value),
      .tbl_word_value         (tbl_word_value),
      .tbl_err_value          (tbl_err_value),
      .ctx_enable             (ctx_enable),
      .regs_ing_tbl_bank      (regs_ing_tbl_bank),
      .ing_regs_form_valid    (ing_regs_form_valid),
      .ing_regs_form_bank     (ing_regs_form_bank),
      .sch_regs_win_done_valid(sch_regs_win_done_valid),
      .sch_regs_win_done_bank (sch_regs_win_done_bank),
      .ctrl_struct_update     (struct_update_q),
      .regs_sch_struct_req    (regs_sch_struct_req),
      .sch_regs_struct_grant  (sch_regs_struct_grant),
      .struct_grant           (struct_grant),
      .dq_tbl_load_active     (dq_tbl_load_active),
      .dq_tbl_struct_load     (dq_tbl_struct_load),
      .dq_tbl_swap_valid      (dq_tbl_swap_valid),
      .dq_tbl_swap_bank       (dq_tbl_swap_bank),
      .dq_tbl_swap_mask       (dq_tbl_swap_mask),
      .tbl_dq_bank_in_use     (tbl_dq_bank_in_use),
      .dma_tbl_valid          (dma_tbl_valid),
      .dma_tbl_ready          (dma_tbl_ready),
      .dma_tbl                (dma_tbl),
      .regs_all_tbl_valid     (regs_all_tbl_valid),
      .regs_all_tbl           (regs_all_tbl),
      .regs_all_tmpl          (regs_all_tmpl),
      .tbl_refused            (tbl_refused),
      .eng_parity_valid       (eng_regs_events.parity_error),
      .eng_parity_table       (eng_regs_events.parity_table),
      .eng_parity_entry       (eng_regs_events.parity_entry),
      .cmt_parity_valid       (cmt_regs_events.parity_error),
      .cmt_parity_count       (cmt_regs_parity_count),
      .cmt_parity_table       (cmt_regs_events.parity_table),
      .cmt_parity_entry       (cmt_regs_events.parity_entry),
      .pg_parity_valid        (pg_regs_parity_valid),
      .pg_parity_count        (pg_regs_parity_count),
      .pg_parity_table        (pg_regs_parity_table),
      .pg_parity_entry        (pg_regs_parity_entry),
      .parity_error           (parity_error)
  );

  // DESCRIPTOR QUEUE
  logic [          31:0] desc0_value;
  logic [          31:0] desc1_value;
  logic [          31:0] desc2_value;
  logic [          31:0] desc_done_value;
  logic                  desc_running;
  logic [DescCountW-1:0] desc_waiting;
  logic [DescCountW-1:0] desc_completions;
  logic                  irq_table_refused;
  logic                  irq_dma_error;
  logic                  irq_desc_done;
  logic                  irq_desc_full;

  lbv_desc_queue #(
      .NumCtx      (NumCtx),
      .NumRecords  (NumRecords),
      .MechEntries (MechEntries),
      .ObsEntries  (ObsEntries),
      .BndEntries  (BndEntries),
      .SchedEntries(SchedEntries),
      .NumSchedules(NumSchedules)
  ) u_desc_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_wr_valid      (wr_global),
      .reg_wr_addr       (aw_addr_q),
      .reg_wr_data       (w_data_q),
      .done_pop          (desc_done_read),
      .desc0_value       (desc0_value),
      .desc1_value       (desc1_value),
      .desc2_value       (desc2_value),
      .done_value        (desc_done_value),
      .running           (desc_running),
      .waiting           (desc_waiting),
      .completions       (desc_completions),
      .tbl_dq_bank_in_use(tbl_dq_bank_in_use),
      .struct_grant      (struct_grant),
      .dq_tbl_load_active(dq_tbl_load_active),
      .dq_tbl_struct_load(dq_tbl_struct_load),
      .dq_tbl_swap_valid (dq_tbl_swap_valid),
      .dq_tbl_swap_bank  (dq_tbl_swap_bank),
      .dq_tbl_swap_mask  (dq_tbl_swap_mask),
      .dq_dma_req_valid  (dq_dma_req_valid),
      .dq_dma_req_ready  (dq_dma_req_ready),
      .dq_dma_req        (dq_dma_req),
      .dma_dq_done_valid (dma_dq_done_valid),
      .dma_dq_done_error (dma_dq_done_error),
      .irq_table_refused (irq_table_refused),
      .irq_dma_error     (irq_dma_error),
      .irq_desc_done     (irq_desc_done),
      .irq_desc_full     (irq_desc_full)
  );

  // EVENTS
  typedef struct packed {
    logic            result;
    logic            bad_packet;
    logic            decode_cycle;
    logic            record;
    logic [7:0]      edges;
    logic            stall;
    logic            idle_prior;
    logic            idle_ingest;
    logic            idle_carry;
    logic            first_prior;
    logic            window;
    logic            iteration;
    logic [LegW-1:0] legs;
    logic            unconverged;
    logic            osd_window;
    logic            osd_solved;
    logic            osd_overflow;
    logic            osd_failed;
    logic            osd_cycle;
    logic            graph_error;
  } count_events_t;

  /* verilator lint_off UNUSEDSIGNAL */  // parity fields go to the table unit, DMA beats come apart
  function automatic count_events_t count_events(input events_t events);
    return
    '{
        result: events.result,
        bad_packet: events.bad_packet,
        decode_cycle: events.decode_cycle,
        record: events.record,
        edges: events.edges,
        stall: events.stall,
        idle_prior: events.idle_prior,
        idle_ingest: events.idle_ingest,
        idle_carry: events.idle_carry,
        first_prior: events.first_prior,
        window: events.window,
        iteration: events.iteration,
        legs: events.window ? events.legs : '0,
        unconverged: events.window && events.unconverged,
        osd_window: events.window && events.osd_window,
        osd_solved: events.window && events.osd_solved,
        osd_overflow: events.window && events.osd_overflow,
        osd_failed: events.window && events.osd_failed,
        osd_cycle: events.osd_cycle,
        graph_error: events.graph_error
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  count_events_t events_any;
  logic          bad_packet;

  assign events_any = count_events(
      eng_regs_events
  ) | count_events(
      cmt_regs_events
  ) | count_events(
      sch_regs_events
  );
  assign bad_packet = ing_regs_bad_packet || events_any.bad_packet;

  // COUNTERS
  logic [NumCounters-1:0][31:0] count_q;
  logic [NumCounters-1:0][31:0] count_add;

  always_comb begin
    count_add = '0;
    count_add[CntResults] = 32'(events_any.result);
    count_add[CntBadPackets] = 32'(bad_packet);
    count_add[CntDecodeCycles] = 32'(events_any.decode_cycle);
    count_add[CntRecords] = 32'(events_any.record);
    count_add[CntEdges] = 32'(events_any.edges);
    count_add[CntStalls] = 32'(events_any.stall);
    count_add[CntIdlePrior] = 32'(events_any.idle_prior);
    count_add[CntIdleIngest] = 32'(events_any.idle_ingest);
    count_add[CntIdleCarry] = 32'(events_any.idle_carry);
    count_add[CntFirstPrior] = 32'(events_any.first_prior);
    count_add[CntWindows] = 32'(events_any.window);
    count_add[CntIterations] = 32'(events_any.iteration);
    count_add[CntLegs] = 32'(events_any.legs);
    count_add[CntUnconverged] = 32'(events_any.unconverged);
    count_add[CntDmaBeats] = 32'(dma_regs_beat);
    count_add[CntOsdWindows] = 32'(events_any.osd_window);
    count_add[CntOsdSolved] = 32'(events_any.osd_solved);
    count_add[CntOsdOverflow] = 32'(events_any.osd_overflow);
    count_add[CntOsdFailed] = 32'(events_any.osd_failed);
    count_add[CntOsdCycles] = 32'(events_any.osd_cycle);
  end

  for (genvar i = 0; i < NumCounters; i++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[i] <= '0;
      end else if (count_add[i] != '0) begin
        count_q[i] <= count_q[i] + count_add[i];
      end
    end
  end : g_count

  // INTERRUPTS
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [IrqW-1:0] irq_set_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqIngest] = bad_packet;
    irq_set[IrqParity] = parity_error;
    irq_set[IrqGraph] = events_any.graph_error;
    irq_set[IrqRefused] = tbl_refused || irq_table_refused;
    irq_set[IrqConfig] = |ctx_refused;
    irq_set[IrqDmaError] = irq_dma_error;
    irq_set[IrqDescDone] = irq_desc_done;
    irq_set[IrqDescFull] = irq_desc_full;
  end

  // A clearing write is applied the cycle after its handshake, so an event of the handshake
  // cycle is held for a cycle and masks the clear of its bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_set_q <= '0;
    end else begin
      irq_set_q <= irq_set;
    end
  end

  assign irq_clear = (wr_global && (aw_addr_q == AddrIrqStatus)) ?
      (w_data_q[IrqW-1:0] & ~irq_set_q) : '0;

  // A new event in the cycle of a clearing write wins, so that no event is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_set != '0) || (irq_clear != '0)) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // READ PATH
  logic        ar_held_q;
  logic [13:0] ar_addr_q;
  logic        r_valid_q;
  logic [31:0] r_data_q;
  logic [31:0] rd_value;
  logic        ar_take;

  assign s_axil_arready = rst_n && !ar_held_q && !r_valid_q;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign desc_done_read = ar_held_q && (ar_addr_q == AddrDescDone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
    end else if (ar_take || ar_held_q) begin
      ar_held_q <= ar_take;
    end
  end

  // READ DECODE
  // The address is decoded as it is taken, so that the read select of the next
  // cycle starts at registered selects and not at the address compares, the
  // context subtract and the counter range checks.
  localparam int unsigned CountIdxW = $clog2(NumCounters);

  logic [        13:0] ar_word;
  logic [         3:0] ar_ctx_index;
  logic                ar_main_count;
  logic                ar_osd_count;
  logic                rd_global_q;
  logic                rd_context_q;
  logic [ CtxSelW-1:0] rd_ctx_q;
  logic                rd_count_q;
  logic [CountIdxW-1:0] rd_count_idx_q;

  assign ar_word = s_axil_araddr[15:2];
  assign ar_ctx_index = ar_word[7:4] - AddrCtxBase[7:4];
  assign ar_main_count = (ar_word >= AddrCountBase) && (ar_word < AddrCountBase + 14'(NumMainCounters));
  assign ar_osd_count = (ar_word >= AddrOsdCountBase) &&
      (ar_word < AddrOsdCountBase + 14'(NumOsdCounters));

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_addr_q      <= ar_word;
      rd_global_q    <= (ar_word[13:6] == '0);
      rd_context_q   <= (ar_word[13:8] == '0) && (ar_word[7:4] >= AddrCtxBase[7:4]) &&
          (ar_ctx_index < 4'(NumCtx));
      rd_ctx_q       <= CtxSelW'(ar_ctx_index);
      rd_count_q     <= ar_main_count || ar_osd_count;
      rd_count_idx_q <= ar_osd_count ? CountIdxW'(ar_word - AddrOsdCountBase + 14'(NumMainCounters)) :
          CountIdxW'(ar_word - AddrCountBase);
    end
  end

  // READ SELECT
  logic [31:0] rd_global_value;
  logic [31:0] rd_context_value;

  always_comb begin
    rd_global_value = '0;
    case (ar_addr_q)
      AddrId: rd_global_value = IdValue;
      AddrBuild: rd_global_value = BuildValue;
      AddrCtrl: rd_global_value = {30'd0, struct_update_q, corr_out_q};
      AddrAlphaBeta: rd_global_value = {20'd0, beta_q, 3'd0, alpha_q};
      AddrIrqStatus: rd_global_value = {24'd0, irq_status_q};
      AddrIrqEnable: rd_global_value = {24'd0, irq_enable_q};
      AddrRelay: rd_global_value = {23'd0, relay_enable_q, 1'b0, relay_solutions_q, 1'b0, relay_legs_q};
      AddrPwlShift: rd_global_value = {28'd0, pwl_shift_q};
      AddrTblSel: rd_global_value = tbl_sel_value;
      AddrTblEntry: rd_global_value = tbl_entry_value;
      AddrTblWord: rd_global_value = tbl_word_value;
      AddrTblErr: rd_global_value = tbl_err_value;
      AddrGStatus: begin
        rd_global_value = {
          11'd0, desc_completions, 3'd0, desc_waiting, 6'd0, desc_running, struct_grant
        };
      end
      AddrVersion: rd_global_value = VersionValue;
      AddrOsd: rd_global_value = {30'd0, osd_grow_q, osd_enable_q};
      AddrDesc0: rd_global_value = desc0_value;
      AddrDesc1: rd_global_value = desc1_value;
      AddrDesc2: rd_global_value = desc2_value;
      AddrDescDone: rd_global_value = desc_done_value;
      default: rd_global_value = rd_count_q ? count_q[rd_count_idx_q] : '0;
    endcase
  end

  always_comb begin
    case (ar_addr_q[3:0])
      CtxCfg0: begin
        rd_context_value = {
          6'd0,
          ctx_q[rd_ctx_q].phases,
          2'd0,
          ctx_q[rd_ctx_q].commit,
          2'd0,
          ctx_q[rd_ctx_q].rounds,
          7'd0,
          ctx_q[rd_ctx_q].enable
        };
      end
      CtxCfg1:    rd_context_value = {8'd0, ctx_q[rd_ctx_q].max_iter, 6'd0, ctx_q[rd_ctx_q].dets};
      CtxBudget:  rd_context_value = ctx_q[rd_ctx_q].budget;
      CtxPosMap0: rd_context_value = ctx_q[rd_ctx_q].pos_map0;
      CtxPosMap1: rd_context_value = ctx_q[rd_ctx_q].pos_map1;
      CtxPosMap2: rd_context_value = 32'(ctx_q[rd_ctx_q].pos_map2);
      CtxStatus: begin
        rd_context_value = {
          ing_regs_status[rd_ctx_q].expected_round,
          11'd0,
          ing_regs_status[rd_ctx_q].last_error,
          ctx_q[rd_ctx_q].config_error,
          ing_regs_status[rd_ctx_q].open
        };
      end
      CtxSeq: begin
        rd_context_value = {12'd0, ing_regs_status[rd_ctx_q].exp_tag, ing_regs_status[rd_ctx_q].win_seq};
      end
      CtxTblBank: rd_context_value = {31'd0, regs_ing_tbl_bank[rd_ctx_q]};
      default: rd_context_value = '0;
    endcase
  end

  assign rd_value = rd_global_q ? rd_global_value : (rd_context_q ? rd_context_value : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (ar_held_q || (s_axil_rvalid && s_axil_rready)) begin
      r_valid_q <= ar_held_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_held_q) begin
      r_data_q <= rd_value;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = 2'b00;

endmodule
