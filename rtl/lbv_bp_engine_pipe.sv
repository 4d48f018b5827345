// Engine record delay line from issue to bank write, with the write and convergence registers.
module lbv_bp_engine_pipe
  import lbv_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // issue at t
    input  logic                             gs_pipe_issue_valid,
    input  logic                             gs_pipe_iter_parity,
    input  logic                             gs_pipe_group_last,
    input  osd_pass_e                        gs_pipe_pass,
    input  logic        [   NumCnp-1:0]      gs_pipe_pair,
    input  logic        [BenesBits-1:0]      gs_pipe_benes,
    input  bank_addr_t  [ NumBanks-1:0]      gs_pipe_bank,
    input  logic                             ctl_pipe_leg_start,
    // read network at t+3
    output logic                             pipe_rdn_valid_t3,
    output logic        [BenesBits-1:0]      pipe_rdn_ctl_t3,
    // lanes and convergence at t+14 and t+15
    output logic                             pipe_vnu_valid_t14,
    output osd_pass_e                        pipe_vnu_pass_t14,
    input  seg_result_t [   NumCnp-1:0][1:0] cnp_pipe_seg,
    output logic                             pipe_eng_valid_t15,
    output logic        [BenesBits-1:0]      pipe_wnb_ctl_t15,
    output seg_result_t [   NumCnp-1:0][1:0] pipe_conv_seg_t15,
    output logic        [   NumCnp-1:0]      pipe_conv_pair_t15,
    output logic                             pipe_conv_group_last_t15,
    output logic                             pipe_conv_valid_t15,
    input  logic                             conv_pipe_kill,
    output logic                             pipe_eng_iteration,
    output logic                             pipe_ctl_resid,
    // scoreboard look-ahead at t+17 and t+18
    output logic                             pipe_gs_wb_valid_t17,
    output bank_addr_t  [ NumBanks-1:0]      pipe_gs_wb_addr_t17,
    output logic                             pipe_gs_wb_valid_t18,
    output bank_addr_t  [ NumBanks-1:0]      pipe_gs_wb_addr_t18,
    // bank write at t+19
    input  post_t       [ NumBanks-1:0]      wnb_pipe_post,
    input  logic        [ NumBanks-1:0]      wnb_pipe_keep,
    output logic                             pipe_eng_wb_valid,
    output bank_addr_t  [ NumBanks-1:0]      pipe_eng_wb_addr,
    output logic                             pipe_vnu_wr_kill,
    output logic                             pipe_vnu_wr_tag,
    output post_t       [ NumBanks-1:0]      pipe_vnu_wr_post,
    output osd_pass_e                        pipe_vnu_wr_pass,
    output logic        [ NumBanks-1:0]      pipe_vnu_wr_keep
);

  localparam int unsigned ReadTap = LatPostRd + LatMemTerm;  // read network input, t+3
  localparam int unsigned LaneTap = ReadTap + LatBenes + LatCnp;  // CNP outputs, t+14
  localparam int unsigned ConvTap = LaneTap + LatVnuLane;  // convergence, t+15
  localparam int unsigned BankTap = LatPipe;  // bank write, t+19
  localparam int unsigned WbTap = BankTap - 2;  // scoreboard look-ahead, t+17

  // DELAY LINE
  // Every field travels in flops, one register of at most 1,152 bits per
  // stage. Register files are avoided here because their write data came
  // straight from the issue ports and missed hold at the macros, whose clock
  // arrives some 100 ps after the registers'.
  typedef struct packed {
    osd_pass_e         pass;
    logic              iter_parity;
    logic              group_last;
    logic [NumCnp-1:0] pair;
  } pipe_flags_t;

  logic        [        BankTap:0]                pipe_valid;
  pipe_flags_t [        ConvTap:0]                pipe_flags;
  logic        [BankTap:ConvTap+1]                pipe_parity;
  logic        [BankTap:ConvTap+1]                pipe_kill;
  osd_pass_e   [BankTap:ConvTap+1]                pipe_pass;
  logic        [        ConvTap:1][BenesBits-1:0] pipe_benes;
  bank_addr_t  [        BankTap:1][ NumBanks-1:0] pipe_bank;

  assign pipe_valid[0] = gs_pipe_issue_valid;

  // Passes reach the delay line's taps but not the convergence check, whose
  // valid has a flop of its own so that no gate is added in front of it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_conv_valid_t15 <= 1'b0;
    else pipe_conv_valid_t15 <= pipe_valid[ConvTap-1] && (pipe_flags[ConvTap-1].pass == PassNone);
  end

  always_comb begin
    pipe_flags[0].pass        = gs_pipe_pass;
    pipe_flags[0].iter_parity = gs_pipe_iter_parity;
    pipe_flags[0].group_last  = gs_pipe_group_last;
    pipe_flags[0].pair        = gs_pipe_pair;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_valid[BankTap:1] <= '0;
    else pipe_valid[BankTap:1] <= pipe_valid[BankTap-1:0];
  end

  for (genvar s = 1; s <= ConvTap; s++) begin : g_flags
    always_ff @(posedge clk) begin
      if (pipe_valid[s-1]) pipe_flags[s] <= pipe_flags[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid[ConvTap]) begin
      pipe_parity[ConvTap+1] <= pipe_flags[ConvTap].iter_parity;
      pipe_kill[ConvTap+1]   <= conv_pipe_kill;
      pipe_pass[ConvTap+1]   <= pipe_flags[ConvTap].pass;
    end
  end

  for (genvar s = ConvTap + 2; s <= BankTap; s++) begin : g_write_flags
    always_ff @(posedge clk) begin
      if (pipe_valid[s-1]) begin
        pipe_parity[s] <= pipe_parity[s-1];
        pipe_kill[s]   <= pipe_kill[s-1];
        pipe_pass[s]   <= pipe_pass[s-1];
      end
    end
  end

  // BENES CONTROL
  always_ff @(posedge clk) begin
    if (pipe_valid[0]) pipe_benes[1] <= gs_pipe_benes;
  end

  for (genvar s = 2; s <= ConvTap; s++) begin : g_benes
    always_ff @(posedge clk) begin
      if (pipe_valid[s-1]) pipe_benes[s] <= pipe_benes[s-1];
    end
  end

  // BANK ADDRESSES
  // The scoreboard looks two writes ahead, so the addresses are tapped at
  // t+17 and t+18 as well.
  always_ff @(posedge clk) begin
    if (pipe_valid[0]) pipe_bank[1] <= gs_pipe_bank;
  end

  for (genvar s = 2; s <= BankTap; s++) begin : g_bank
    always_ff @(posedge clk) begin
      if (pipe_valid[s-1]) pipe_bank[s] <= pipe_bank[s-1];
    end
  end

  // TAPS
  assign pipe_rdn_valid_t3        = pipe_valid[ReadTap];
  assign pipe_rdn_ctl_t3          = pipe_benes[ReadTap];
  assign pipe_vnu_valid_t14       = pipe_valid[LaneTap];
  assign pipe_vnu_pass_t14        = pipe_flags[LaneTap].pass;
  assign pipe_eng_valid_t15       = pipe_valid[ConvTap];
  assign pipe_conv_pair_t15       = pipe_flags[ConvTap].pair;
  assign pipe_conv_group_last_t15 = pipe_flags[ConvTap].group_last;
  assign pipe_wnb_ctl_t15         = pipe_benes[ConvTap];
  assign pipe_gs_wb_valid_t17     = pipe_valid[WbTap];
  assign pipe_gs_wb_addr_t17      = pipe_bank[WbTap];
  assign pipe_gs_wb_valid_t18     = pipe_valid[WbTap+1];
  assign pipe_gs_wb_addr_t18      = pipe_bank[WbTap+1];
  assign pipe_eng_wb_valid        = pipe_valid[BankTap];
  assign pipe_eng_wb_addr         = pipe_bank[BankTap];
  assign pipe_vnu_wr_kill         = pipe_kill[BankTap];
  assign pipe_vnu_wr_tag          = pipe_parity[BankTap];
  assign pipe_vnu_wr_pass         = pipe_pass[BankTap];

  // WRITE REGISTER
  always_ff @(posedge clk) begin
    if (pipe_valid[BankTap-1]) begin
      pipe_vnu_wr_post <= wnb_pipe_post;
      pipe_vnu_wr_keep <= wnb_pipe_keep;
    end
  end

  // CONVERGENCE REGISTER
  always_ff @(posedge clk) begin
    if (pipe_valid[LaneTap]) pipe_conv_seg_t15 <= cnp_pipe_seg;
  end

  // RESIDUAL ROWS OF A MARK PASS
  // A row ends unsatisfied on its last segment. Registered, so the control
  // sees it at t+16, before the pass has drained.
  logic resid_any;

  always_comb begin
    resid_any = 1'b0;
    for (int k = 0; k < NumCnp; k++) begin
      for (int h = 0; h < 2; h++) begin
        resid_any |= pipe_conv_seg_t15[k][h].valid && pipe_conv_seg_t15[k][h].last &&
            !pipe_conv_seg_t15[k][h].satisfied;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_ctl_resid <= 1'b0;
    else
      pipe_ctl_resid <= pipe_valid[ConvTap] && (pipe_flags[ConvTap].pass == PassMark) && resid_any;
  end

  // ITERATIONS KEPT
  // Counted on the records whose write-back is kept, so that iterations that
  // issue past a converging group are not reported. Kept records form an
  // unbroken run from the leg start, and the parity changes with every
  // iteration. Passes are not iterations.
  logic pipe_kept;
  logic kept_seen;
  logic kept_parity;

  assign pipe_kept = pipe_conv_valid_t15 && !conv_pipe_kill;
  assign pipe_eng_iteration = pipe_kept &&
      (!kept_seen || (pipe_flags[ConvTap].iter_parity != kept_parity));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_seen   <= 1'b0;
      kept_parity <= 1'b0;
    end else if (ctl_pipe_leg_start) begin
      kept_seen <= 1'b0;
    end else if (pipe_kept) begin
      kept_seen   <= 1'b1;
      kept_parity <= pipe_flags[ConvTap].iter_parity;
    end
  end

endmodule
