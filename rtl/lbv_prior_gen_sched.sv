// Schedule path of the prior generator: schedule tables and the double-buffered slot scratch.
module lbv_prior_gen_sched
  import lbv_pkg::*;
#(
    parameter int unsigned SchedEntries = 65536,
    parameter int unsigned NumSchedules = 256,
    parameter bit HasHeat = 1'b1,
    localparam int unsigned SchedIdW = (NumSchedules > 1) ? $clog2(NumSchedules) : 1
) (
    input logic clk,
    input logic rst_n,

    // table writes
    input logic    regs_all_tbl_valid,
    input tbl_wr_t regs_all_tbl,

    // job start
    input logic       job_start,
    input logic [3:0] job_pwl_shift,
    input logic       job_bank,

    // directory read for the round in lookahead
    input logic                dir_rd_en,
    input logic [SchedIdW-1:0] dir_rd_sched,

    // slot fill from the directory entry last read
    input  logic fill_start,
    input  logic fill_half,
    output logic fill_busy,
    output logic fill_done,

    // slot reads, one per mechanism, values two cycles after rd_en
    input  logic                                              rd_en,
    input  logic                                              rd_half,
    input  logic [PriorLanes-1:0][MechPerCol-1:0][SchedW-1:0] rd_slot,
    output logic [PriorLanes-1:0][MechPerCol-1:0]             rd_idle_sign,
    output mag_t [PriorLanes-1:0][MechPerCol-1:0]             rd_idle_mag,
    output logic [PriorLanes-1:0][MechPerCol-1:0]             rd_idle_bad,
    output logic [PriorLanes-1:0][MechPerCol-1:0]             rd_transport_sign,
    output mag_t [PriorLanes-1:0][MechPerCol-1:0]             rd_transport_mag,
    output logic [PriorLanes-1:0][MechPerCol-1:0]             rd_transport_bad,

    // parity errors of tables 7 to 10
    output logic           parity_valid,
    output logic    [ 1:0] parity_count,
    output tbl_id_e        parity_table,
    output logic    [15:0] parity_entry
);

  localparam int unsigned FillLanes = 32;
  localparam int unsigned FillLaneW = $clog2(FillLanes);
  localparam int unsigned IonSlots = 1 << SchedW;
  localparam int unsigned Chunks = IonSlots / FillLanes;
  localparam int unsigned ChunkW = $clog2(Chunks);
  localparam int unsigned SchedRows = SchedEntries / FillLanes;
  localparam int unsigned SchedRowW = $clog2(SchedRows);
  localparam int unsigned SchedAddrW = $clog2(SchedEntries);
  localparam int unsigned PwlEntries = 64;
  localparam int unsigned PwlIdxW = $clog2(PwlEntries);
  localparam int unsigned HeatEntries = 256;
  localparam int unsigned TicksW = 16;
  localparam int unsigned TransW = 8;
  localparam int unsigned CountW = 9;
  localparam int unsigned ProductW = LlrW + TicksW;
  localparam int unsigned FracHalfW = TicksW / 2;
  localparam int unsigned PartialW = LlrW + FracHalfW;

  typedef struct packed {
    logic              parity;
    logic [TransW-1:0] transports;
    logic [TicksW-1:0] ticks;
  } sched_word_t;

  typedef struct packed {
    logic              parity;
    logic [CountW-1:0] count;
    logic [TicksW-1:0] first;
  } dir_word_t;

  typedef struct packed {
    logic parity;
    llr_t slope;
    llr_t llr;
  } pwl_word_t;

  typedef struct packed {
    logic parity;
    llr_t llr;
  } heat_word_t;

  typedef struct packed {
    logic bad;
    logic sign;
    mag_t mag;
  } slot_llr_t;

  // The stored bits of a one-word entry sit at its bottom; the dropped bits above them are folded
  // out of the word's parity bit.
  function automatic logic fold_parity(input logic [31:0] data, input logic parity,
                                       input int unsigned kept);
    logic folded;
    folded = parity;
    for (int i = 0; i < 32; i++) begin
      if (i >= kept) begin
        folded ^= data[i];
      end
    end
    return folded;
  endfunction

  // A table LLR of -128 is read as -127.
  function automatic slot_llr_t to_sign_mag(input logic bad, input llr_t value);
    slot_llr_t result;
    result.bad  = bad;
    result.sign = value[LlrW-1];
    if (value == llr_t'(-128)) begin
      result.mag = mag_t'(LlrMax);
    end else if (value[LlrW-1]) begin
      result.mag = mag_t'(-value);
    end else begin
      result.mag = mag_t'(value);
    end
    return result;
  endfunction

  // TABLE WRITES
  // A write holds up to four consecutive one-word entries. The directory, PWL and heating tables
  // take them through four ports picked by the low entry bits, and the schedule table through its
  // 32 banks, so the lanes of one write never meet at a port.
  // TABLE BUS INPUT
  // The bus is registered on entry, because it crosses the block from the register block and
  // fans out here to every schedule RAM. Writes land one cycle later than in the other readers,
  // and the fill's wait on a schedule write takes the registered write, so it still reads the
  // words written.
  logic    tbl_valid_q;
  tbl_wr_t tbl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_q <= 1'b0;
    end else begin
      tbl_valid_q <= regs_all_tbl_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_all_tbl_valid) begin
      tbl_q <= regs_all_tbl;
    end
  end

  localparam int unsigned TblPorts = TblLanes;
  localparam int unsigned TblPortW = $clog2(TblPorts);

  logic      [TblLanes-1:0] tbl_single;
  logic      [TblPorts-1:0] port_valid;
  tbl_lane_t [TblPorts-1:0] port_lane;
  logic      [TblPorts-1:0] dir_store;
  logic      [TblPorts-1:0] pwl_store;

  always_comb begin
    for (int j = 0; j < TblLanes; j++) begin
      tbl_single[j] = tbl_valid_q && tbl_q.valid[j] && tbl_q.lane[j].last &&
          (tbl_q.lane[j].word == 7'd0);
    end
  end

  for (genvar p = 0; p < TblPorts; p++) begin : g_port
    always_comb begin
      port_valid[p] = 1'b0;
      port_lane[p]  = '0;
      for (int j = 0; j < TblLanes; j++) begin
        if (tbl_single[j] && (tbl_q.lane[j].entry[TblPortW-1:0] == TblPortW'(p))) begin
          port_valid[p] = 1'b1;
          port_lane[p]  = tbl_q.lane[j];
        end
      end
    end

    assign dir_store[p] = port_valid[p] && (tbl_q.table_id == TblSchedDir) &&
        (32'(port_lane[p].entry) < NumSchedules);
    assign pwl_store[p] = port_valid[p] && (tbl_q.table_id == TblPwl) &&
        (32'(port_lane[p].entry) < PwlEntries);
  end : g_port

  // DIRECTORY
  // Four banks by the low bits of the schedule ID, bank 1 of the table above bank 0 in each
  localparam int unsigned DirRowW = SchedIdW - TblPortW;

  dir_word_t [TblPorts-1:0] dir_wr;
  dir_word_t [TblPorts-1:0] dir_bank_rd;
  dir_word_t                dir_rd;

  logic                     bank_q;  // bank of the running job

  always_ff @(posedge clk) begin
    if (job_start) begin
      bank_q <= job_bank;
    end
  end

  for (genvar p = 0; p < TblPorts; p++) begin : g_dir
    assign dir_wr[p] = '{
            parity: fold_parity(port_lane[p].data, port_lane[p].parity, TicksW + CountW),
            count: port_lane[p].data[TicksW+:CountW],
            first: port_lane[p].data[TicksW-1:0]
        };

    lbv_ram_1r1w #(
        .Depth(2 * NumSchedules / TblPorts),
        .Width($bits(dir_word_t))
    ) u_dir_ram (
        .clk    (clk),
        .wr_en  (dir_store[p]),
        .wr_addr({tbl_q.bank, DirRowW'(port_lane[p].entry >> TblPortW)}),
        .wr_data(dir_wr[p]),
        .rd_en  (dir_rd_en && (dir_rd_sched[TblPortW-1:0] == TblPortW'(p))),
        .rd_addr({bank_q, dir_rd_sched[SchedIdW-1:TblPortW]}),
        .rd_data(dir_bank_rd[p])
    );
  end : g_dir

  // The schedule ID is kept for a parity report on its entry, and its low bits pick the bank.
  logic [SchedIdW-1:0] dir_rd_sched_q;

  always_ff @(posedge clk) begin
    if (dir_rd_en) begin
      dir_rd_sched_q <= dir_rd_sched;
    end
  end

  assign dir_rd = dir_bank_rd[dir_rd_sched_q[TblPortW-1:0]];

  // PWL TABLE
  pwl_word_t [1:0][PwlEntries-1:0] pwl_q;
  pwl_word_t [PwlEntries-1:0] pwl_table;

  for (genvar k = 0; k < 2; k++) begin : g_pwl_bank
    for (genvar e = 0; e < PwlEntries; e++) begin : g_pwl_entry
      localparam int unsigned Port = e % TblPorts;

      always_ff @(posedge clk) begin
        if (pwl_store[Port] && (tbl_q.bank == 1'(k)) &&
            (port_lane[Port].entry[PwlIdxW-1:0] == PwlIdxW'(e))) begin
          pwl_q[k][e] <= '{
              parity: fold_parity(port_lane[Port].data, port_lane[Port].parity, 2 * LlrW),
              slope: port_lane[Port].data[LlrW+:LlrW],
              llr: port_lane[Port].data[LlrW-1:0]
          };
        end
      end
    end : g_pwl_entry
  end : g_pwl_bank

  assign pwl_table = pwl_q[bank_q];

  // HEATING TABLE
  heat_word_t [HeatEntries-1:0] heat_table;

  if (HasHeat) begin : g_heat
    logic       [   TblPorts-1:0] heat_store;
    heat_word_t [   TblPorts-1:0] heat_wr;
    heat_word_t [HeatEntries-1:0] heat_low_q;  // bank 0
    heat_word_t [HeatEntries-1:0] heat_high_q;  // bank 1

    for (genvar p = 0; p < TblPorts; p++) begin : g_port
      assign heat_store[p] = port_valid[p] && (tbl_q.table_id == TblHeat) &&
          (32'(port_lane[p].entry) < HeatEntries);
      assign heat_wr[p] = '{
              parity: fold_parity(port_lane[p].data, port_lane[p].parity, LlrW),
              llr: port_lane[p].data[LlrW-1:0]
          };
    end : g_port

    for (genvar e = 0; e < HeatEntries; e++) begin : g_entry
      localparam int unsigned Port = e % TblPorts;
      logic store;

      assign store = heat_store[Port] && (port_lane[Port].entry[TransW-1:0] == TransW'(e));

      always_ff @(posedge clk) begin
        if (store && !tbl_q.bank) begin
          heat_low_q[e] <= heat_wr[Port];
        end
      end

      always_ff @(posedge clk) begin
        if (store && tbl_q.bank) begin
          heat_high_q[e] <= heat_wr[Port];
        end
      end
    end : g_entry

    assign heat_table = bank_q ? heat_high_q : heat_low_q;
  end : g_heat
  else begin : g_no_heat
    assign heat_table = '0;
  end : g_no_heat

  // FILL CONTROL
  logic [       3:0] shift_q;  // PWL_SHIFT of the running job
  logic              active_q;
  logic [ChunkW-1:0] chunk_q;
  logic              half_q;
  logic [TicksW-1:0] first_q;
  logic [CountW-1:0] count_q;
  logic              dir_bad_q;
  logic              dir_bad;
  logic              chunk_last;
  logic              sched_wr_meet;
  logic              sched_read;

  // The table banks sit in single-port RAMs. A load into a bank in use is refused, but a context
  // enabled during a load makes the bank in use mid-load, so the fill waits out any cycle in
  // which the table bus writes the bank it reads.
  assign sched_wr_meet = tbl_valid_q && (tbl_q.table_id == TblSched) &&
      (tbl_q.bank == bank_q);
  assign sched_read = active_q && !sched_wr_meet;

  assign dir_bad = fill_start && ((^{dir_rd.count, dir_rd.first}) != dir_rd.parity);
  assign chunk_last = sched_read && (chunk_q == ChunkW'(Chunks - 1));

  // The masks of PWL_SHIFT are formed once per job, to keep a shifter off the stage 1 path.
  logic [TicksW-1:0] over_mask_q;  // ticks past the table's end
  logic [TicksW-1:0] frac_mask_q;
  logic [TicksW-1:0] frac_full_q;  // 2^S

  always_ff @(posedge clk) begin
    if (job_start) begin
      shift_q     <= job_pwl_shift;
      over_mask_q <= TicksW'(~((32'(PwlEntries) << job_pwl_shift) - 1));
      frac_mask_q <= (TicksW'(1) << job_pwl_shift) - 1'b1;
      frac_full_q <= TicksW'(1) << job_pwl_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_start) begin
      half_q    <= fill_half;
      first_q   <= dir_rd.first;
      count_q   <= dir_rd.count;
      dir_bad_q <= dir_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (fill_start || chunk_last) begin
      active_q <= fill_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_q <= '0;
    end else if (fill_start || sched_read) begin
      chunk_q <= fill_start ? '0 : chunk_q + 1'b1;
    end
  end

  // STAGE 0: SCHEDULE READ
  // Slots 32c to 32c+31 are 32 consecutive entries, so each bank holds exactly one of them.
  // The schedule RAMs take their table bank from a copy of bank_q, because bank_q also selects
  // every PWL and heating entry and its buffer tree would sit at the head of the stage 1 path.
  // The copy is reset and bank_q is not, so that synthesis does not merge the two.
  logic        [   TicksW-1:0] chunk_base;
  logic        [FillLanes-1:0] bank_wrap;  // banks whose slot lies in the next row
  sched_word_t [FillLanes-1:0] sched_rd;
  logic        [FillLanes-1:0] sched_rd_bad;  // parity of each bank's word
  logic                        sched_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_bank_q <= 1'b0;
    end else if (job_start) begin
      sched_bank_q <= job_bank;
    end
  end

  assign chunk_base = first_q + TicksW'({chunk_q, FillLaneW'(0)});
  assign bank_wrap  = (FillLanes'(1) << chunk_base[FillLaneW-1:0]) - 1'b1;

  for (genvar b = 0; b < FillLanes; b++) begin : g_sched_bank
    logic                        sched_bank_store;
    /* verilator lint_off UNUSEDSIGNAL */  // word and last already checked in the select
    tbl_lane_t                   sched_lane;
    /* verilator lint_on UNUSEDSIGNAL */
    sched_word_t                 sched_wr;
    logic        [SchedRowW-1:0] sched_row;
    sched_word_t [          1:0] sched_bank_rd;

    always_comb begin
      sched_bank_store = 1'b0;
      sched_lane = '0;
      for (int j = 0; j < TblLanes; j++) begin
        if (tbl_single[j] && (tbl_q.table_id == TblSched) &&
            (32'(tbl_q.lane[j].entry) < SchedEntries) &&
            (tbl_q.lane[j].entry[FillLaneW-1:0] == FillLaneW'(b))) begin
          sched_bank_store = 1'b1;
          sched_lane = tbl_q.lane[j];
        end
      end
    end

    assign sched_wr = '{
            parity: fold_parity(sched_lane.data, sched_lane.parity, TicksW + TransW),
            transports: sched_lane.data[TicksW+:TransW],
            ticks: sched_lane.data[TicksW-1:0]
        };
    assign sched_row = SchedRowW'(chunk_base >> FillLaneW) + SchedRowW'(bank_wrap[b]);

    // One RAM per table bank, so that a load into the other bank never takes the port
    for (genvar k = 0; k < 2; k++) begin : g_table_bank
      lbv_ram_1rw_ports #(
          .Depth(SchedRows),
          .Width($bits(sched_word_t))
      ) u_sched_ram (
          .clk    (clk),
          .wr_en  (sched_bank_store && (tbl_q.bank == 1'(k))),
          .wr_addr(SchedRowW'(sched_lane.entry >> FillLaneW)),
          .wr_data(sched_wr),
          .rd_en  (sched_read && (sched_bank_q == 1'(k))),
          .rd_addr(sched_row),
          .rd_data(sched_bank_rd[k])
      );
    end : g_table_bank

    // The parity is checked on each bank's word before the slot rotation, so the XOR tree runs
    // beside the table bank select instead of after it.
    assign sched_rd[b] = sched_bank_rd[sched_bank_q];
    assign sched_rd_bad[b] = sched_bank_q ? (^sched_bank_rd[1]) : (^sched_bank_rd[0]);
  end : g_sched_bank

  // PIPELINE CONTROL
  // Stage 1 has the schedule words, stage 2 the table indices, stage 3 the PWL and heating
  // entries, stage 4 the two halves of the slope product and stage 5 the shifted product; the
  // slot LLRs are written at the end of stage 5.
  localparam int unsigned Stages = 5;

  logic [  Stages:1]             stage_valid_q;
  logic [  Stages:1][ChunkW-1:0] stage_chunk_q;
  logic [TicksW-1:0]             stage1_base_q;
  logic [TicksW-1:0]             stage2_base_q;  // for a schedule parity report

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (active_q || (stage_valid_q != '0)) begin
      stage_valid_q <= {stage_valid_q[Stages-1:1], sched_read};
    end
  end

  always_ff @(posedge clk) begin
    if (sched_read) begin
      stage_chunk_q[1] <= chunk_q;
      stage1_base_q    <= chunk_base;
    end
  end

  for (genvar s = 2; s <= Stages; s++) begin : g_chunk
    always_ff @(posedge clk) begin
      if (stage_valid_q[s-1]) begin
        stage_chunk_q[s] <= stage_chunk_q[s-1];
      end
    end
  end : g_chunk

  assign fill_busy = active_q || (stage_valid_q != '0);
  assign fill_done = stage_valid_q[Stages] && (stage_chunk_q[Stages] == ChunkW'(Chunks - 1));

  // STAGE 1: SLOT ORDER, COUNT AND PWL INDEX
  // The bad bits stay in RAM bank order here and are turned to slot order in stage 2, so that
  // stage 1 ends with the parity tree and the table bank select.
  logic [FillLanes-1:0]              slot_in;
  logic [FillLanes-1:0][PwlIdxW-1:0] pwl_index;
  logic [FillLanes-1:0][ TicksW-1:0] frac;
  logic [FillLanes-1:0][ TransW-1:0] transports;

  logic [FillLanes-1:0]              stage2_slot_in_q;
  logic [FillLanes-1:0]              stage2_bank_bad_q;  // by RAM bank
  logic [FillLanes-1:0][PwlIdxW-1:0] stage2_pwl_index_q;
  logic [FillLanes-1:0][ TicksW-1:0] stage2_frac_q;
  logic [FillLanes-1:0][ TransW-1:0] stage2_transports_q;

  for (genvar i = 0; i < FillLanes; i++) begin : g_slot
    logic [FillLaneW-1:0] bank;
    /* verilator lint_off UNUSEDSIGNAL */  // the parity was checked per bank
    sched_word_t word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [TicksW-1:0] ticks;
    /* verilator lint_off UNUSEDSIGNAL */  // the index takes the low bits
    logic [TicksW-1:0] step;
    /* verilator lint_on UNUSEDSIGNAL */
    logic step_over;

    assign bank = stage1_base_q[FillLaneW-1:0] + FillLaneW'(i);
    assign word = sched_rd[bank];
    assign slot_in[i] = {1'b0, stage_chunk_q[1], FillLaneW'(i)} < count_q;
    assign ticks = slot_in[i] ? word.ticks : '0;
    assign transports[i] = slot_in[i] ? word.transports : '0;

    // Past the table's end the last segment is extended by one whole slope, which is a fraction
    // of exactly 2^S.
    assign step = ticks >> shift_q;
    assign step_over = (ticks & over_mask_q) != '0;
    assign pwl_index[i] = step_over ? PwlIdxW'(PwlEntries - 1) : step[PwlIdxW-1:0];
    assign frac[i] = step_over ? frac_full_q : (ticks & frac_mask_q);
  end : g_slot

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      stage2_base_q       <= stage1_base_q;
      stage2_slot_in_q    <= slot_in;
      stage2_bank_bad_q   <= sched_rd_bad;
      stage2_pwl_index_q  <= pwl_index;
      stage2_frac_q       <= frac;
      stage2_transports_q <= transports;
    end
  end

  // STAGE 2: PWL AND HEATING LOOKUP
  logic [FillLanes-1:0] stage2_sched_bad;

  for (genvar i = 0; i < FillLanes; i++) begin : g_sched_bad
    logic [FillLaneW-1:0] bank;

    assign bank = stage2_base_q[FillLaneW-1:0] + FillLaneW'(i);
    assign stage2_sched_bad[i] = stage2_slot_in_q[i] && stage2_bank_bad_q[bank];
  end : g_sched_bad

  logic [FillLanes-1:0]              pwl_bad;
  logic [FillLanes-1:0]              heat_bad;

  llr_t [FillLanes-1:0]              stage3_llr_q;
  llr_t [FillLanes-1:0]              stage3_slope_q;
  logic [FillLanes-1:0][ TicksW-1:0] stage3_frac_q;
  llr_t [FillLanes-1:0]              stage3_heat_q;
  logic [FillLanes-1:0]              stage3_idle_bad_q;
  logic [FillLanes-1:0]              stage3_heat_bad_q;
  logic [FillLanes-1:0]              stage3_sched_bad_q;  // for a schedule parity report
  logic [TicksW-1:0]                 stage3_base_q;
  logic [FillLanes-1:0]              stage3_pwl_word_bad_q;  // for a PWL parity report
  logic [FillLanes-1:0]              stage3_heat_word_bad_q;  // for a heating parity report
  logic [FillLanes-1:0][PwlIdxW-1:0] stage3_pwl_index_q;
  logic [FillLanes-1:0][ TransW-1:0] stage3_transports_q;

  // The schedule report is taken from stage 3 with the PWL and heating reports, so that the
  // bad-word select and the entry's add start at flops.
  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      stage3_sched_bad_q <= stage2_sched_bad;
      stage3_base_q      <= stage2_base_q;
    end
  end

  for (genvar i = 0; i < FillLanes; i++) begin : g_lookup
    pwl_word_t  pwl;
    heat_word_t heat;

    assign pwl = pwl_table[stage2_pwl_index_q[i]];
    assign heat = heat_table[stage2_transports_q[i]];
    assign pwl_bad[i] = (^{pwl.slope, pwl.llr}) != pwl.parity;
    assign heat_bad[i] = HasHeat && ((^heat.llr) != heat.parity);

    always_ff @(posedge clk) begin
      if (stage_valid_q[2]) begin
        stage3_llr_q[i]           <= (pwl.llr == llr_t'(-128)) ? llr_t'(-LlrMax) : pwl.llr;
        stage3_slope_q[i]         <= pwl.slope;
        stage3_frac_q[i]          <= stage2_frac_q[i];
        stage3_heat_q[i]          <= heat.llr;
        stage3_idle_bad_q[i]      <= dir_bad_q || stage2_sched_bad[i] || pwl_bad[i];
        stage3_heat_bad_q[i]      <= dir_bad_q || stage2_sched_bad[i] || heat_bad[i];
        stage3_pwl_word_bad_q[i]  <= pwl_bad[i];
        stage3_heat_word_bad_q[i] <= heat_bad[i];
        stage3_pwl_index_q[i]     <= stage2_pwl_index_q[i];
        stage3_transports_q[i]    <= stage2_transports_q[i];
      end
    end
  end : g_lookup

  // STAGE 3: SLOPE TIMES EACH HALF OF THE FRACTION
  logic [FillLanes-1:0][PartialW-1:0] stage4_low_q;
  logic [FillLanes-1:0][PartialW-1:0] stage4_high_q;
  llr_t [FillLanes-1:0]               stage4_llr_q;
  llr_t [FillLanes-1:0]               stage4_heat_q;
  logic [FillLanes-1:0]               stage4_idle_bad_q;
  logic [FillLanes-1:0]               stage4_heat_bad_q;

  for (genvar i = 0; i < FillLanes; i++) begin : g_partial
    logic signed [ FracHalfW:0] frac_low;
    logic signed [ FracHalfW:0] frac_high;
    logic signed [PartialW-1:0] low;
    logic signed [PartialW-1:0] high;

    assign frac_low = {1'b0, stage3_frac_q[i][FracHalfW-1:0]};
    assign frac_high = {1'b0, stage3_frac_q[i][TicksW-1:FracHalfW]};
    assign low = $signed(stage3_slope_q[i]) * frac_low;
    assign high = $signed(stage3_slope_q[i]) * frac_high;

    always_ff @(posedge clk) begin
      if (stage_valid_q[3]) begin
        stage4_low_q[i]      <= low;
        stage4_high_q[i]     <= high;
        stage4_llr_q[i]      <= stage3_llr_q[i];
        stage4_heat_q[i]     <= stage3_heat_q[i];
        stage4_idle_bad_q[i] <= stage3_idle_bad_q[i];
        stage4_heat_bad_q[i] <= stage3_heat_bad_q[i];
      end
    end
  end : g_partial

  // STAGE 4: SLOPE TIMES FRACTION, SHIFTED
  // The shift is taken a stage ahead of the saturation, to keep the fan-out of the shift
  // register off the scratch write.
  logic [FillLanes-1:0][15:0] stage5_term_q;
  llr_t [FillLanes-1:0]       stage5_llr_q;
  llr_t [FillLanes-1:0]       stage5_heat_q;
  logic [FillLanes-1:0]       stage5_idle_bad_q;
  logic [FillLanes-1:0]       stage5_heat_bad_q;

  for (genvar i = 0; i < FillLanes; i++) begin : g_product
    logic signed [ProductW-1:0] high;
    logic signed [ProductW-1:0] low;
    logic signed [ProductW-1:0] product;
    logic signed [        15:0] term;

    assign high = ProductW'($signed(stage4_high_q[i]));
    assign low = ProductW'($signed(stage4_low_q[i]));
    assign product = (high <<< FracHalfW) + low;

    // The arithmetic shift is the floor of the division by 2^S.
    assign term = 16'(product >>> shift_q);

    always_ff @(posedge clk) begin
      if (stage_valid_q[4]) begin
        stage5_term_q[i]     <= term;
        stage5_llr_q[i]      <= stage4_llr_q[i];
        stage5_heat_q[i]     <= stage4_heat_q[i];
        stage5_idle_bad_q[i] <= stage4_idle_bad_q[i];
        stage5_heat_bad_q[i] <= stage4_heat_bad_q[i];
      end
    end
  end : g_product

  // STAGE 5: INTERPOLATION AND SATURATION
  slot_llr_t [FillLanes-1:0] idle_fill;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by the heating scratch
  slot_llr_t [FillLanes-1:0] heat_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < FillLanes; i++) begin : g_interp
    logic signed [15:0] sum;

    assign sum = 16'($signed(stage5_llr_q[i])) + stage5_term_q[i];
    assign idle_fill[i] = to_sign_mag(stage5_idle_bad_q[i], sat_llr(sum));
    assign heat_fill[i] = to_sign_mag(stage5_heat_bad_q[i], stage5_heat_q[i]);
  end : g_interp

  // SLOT READ REQUEST
  // The slot numbers arrive from the mechanism RAM's read data, and the half and the enable from
  // registers. All three are registered here, so that the 256:1 scratch select starts at flops
  // beside the scratch and carries no port budget.
  logic                                              read_en_q;
  logic                                              read_half_q;
  logic [PriorLanes-1:0][MechPerCol-1:0][SchedW-1:0] read_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en_q <= 1'b0;
    end else begin
      read_en_q <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_half_q <= rd_half;
      read_slot_q <= rd_slot;
    end
  end

  // SLOT SCRATCH
  // Two halves of 256 slots held in flops, so that all 64 mechanism reads of a cycle are served.
  // Every mechanism of a group reads the same half, so the half is selected once for all of them.
  logic      [Chunks-1:0] chunk_write;
  slot_llr_t              idle_low_q  [IonSlots];  // half 0
  slot_llr_t              idle_high_q [IonSlots];  // half 1
  slot_llr_t              idle_view   [IonSlots];
  slot_llr_t              heat_view   [IonSlots];

  for (genvar c = 0; c < Chunks; c++) begin : g_write
    assign chunk_write[c] = stage_valid_q[Stages] && (stage_chunk_q[Stages] == ChunkW'(c));
  end : g_write

  always_ff @(posedge clk) begin
    for (int c = 0; c < Chunks; c++) begin
      for (int i = 0; i < FillLanes; i++) begin
        if (chunk_write[c] && !half_q) begin
          idle_low_q[c*FillLanes+i] <= idle_fill[i];
        end
        if (chunk_write[c] && half_q) begin
          idle_high_q[c*FillLanes+i] <= idle_fill[i];
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < IonSlots; s++) begin
      idle_view[s] = read_half_q ? idle_high_q[s] : idle_low_q[s];
    end
  end

  if (HasHeat) begin : g_heat_scratch
    slot_llr_t heat_low_q [IonSlots];
    slot_llr_t heat_high_q[IonSlots];

    always_ff @(posedge clk) begin
      for (int c = 0; c < Chunks; c++) begin
        for (int i = 0; i < FillLanes; i++) begin
          if (chunk_write[c] && !half_q) begin
            heat_low_q[c*FillLanes+i] <= heat_fill[i];
          end
          if (chunk_write[c] && half_q) begin
            heat_high_q[c*FillLanes+i] <= heat_fill[i];
          end
        end
      end
    end

    always_comb begin
      for (int s = 0; s < IonSlots; s++) begin
        heat_view[s] = read_half_q ? heat_high_q[s] : heat_low_q[s];
      end
    end
  end : g_heat_scratch
  else begin : g_no_heat_scratch
    always_comb begin
      for (int s = 0; s < IonSlots; s++) begin
        heat_view[s] = '0;
      end
    end
  end : g_no_heat_scratch

  // SLOT READS
  // The selected values are registered here too, so that the select ends in flops beside the
  // scratch rather than in the prior generator's decode.
  for (genvar l = 0; l < PriorLanes; l++) begin : g_read_lane
    for (genvar m = 0; m < MechPerCol; m++) begin : g_read_mech
      slot_llr_t idle_q;
      slot_llr_t heat_q;

      always_ff @(posedge clk) begin
        if (read_en_q) begin
          idle_q <= idle_view[read_slot_q[l][m]];
          heat_q <= heat_view[read_slot_q[l][m]];
        end
      end

      assign rd_idle_sign[l][m] = idle_q.sign;
      assign rd_idle_mag[l][m] = idle_q.mag;
      assign rd_idle_bad[l][m] = idle_q.bad;
      assign rd_transport_sign[l][m] = heat_q.sign;
      assign rd_transport_mag[l][m] = heat_q.mag;
      assign rd_transport_bad[l][m] = heat_q.bad;
    end : g_read_mech
  end : g_read_lane

  // PARITY REPORTS
  // Every table reported in a cycle counts, and the directory, then the lowest slot of the
  // schedule, PWL and heating checks is named. Each check is reported from the
  // stage after it, so that the lookup and the lane search are not in one cycle.
  logic    [FillLaneW-1:0] sched_bad_lane;
  logic    [FillLaneW-1:0] pwl_bad_lane;
  logic    [FillLaneW-1:0] heat_bad_lane;
  logic                    sched_report;
  logic                    pwl_report;
  logic                    heat_report;
  logic                    report;
  logic    [          1:0] report_count;
  tbl_id_e                 report_table;
  logic    [         15:0] report_entry;
  logic                    parity_valid_q;
  logic    [          1:0] parity_count_q;
  tbl_id_e                 parity_table_q;
  logic    [         15:0] parity_entry_q;

  always_comb begin
    sched_bad_lane = '0;
    pwl_bad_lane   = '0;
    heat_bad_lane  = '0;
    for (int i = FillLanes - 1; i >= 0; i--) begin
      if (stage3_sched_bad_q[i]) begin
        sched_bad_lane = FillLaneW'(i);
      end
      if (stage3_pwl_word_bad_q[i]) begin
        pwl_bad_lane = FillLaneW'(i);
      end
      if (stage3_heat_word_bad_q[i]) begin
        heat_bad_lane = FillLaneW'(i);
      end
    end
  end

  // Each table is reported at its first bad word of the job. The directory is read only while
  // the stages are empty, so at most three reports meet.
  logic [3:0] reported_q;  // directory, schedule, PWL, heating
  logic       dir_report;

  assign dir_report   = dir_bad && !reported_q[0];
  assign sched_report = stage_valid_q[3] && (stage3_sched_bad_q != '0) && !reported_q[1];
  assign pwl_report   = stage_valid_q[3] && (stage3_pwl_word_bad_q != '0) && !reported_q[2];
  assign heat_report  = stage_valid_q[3] && (stage3_heat_word_bad_q != '0) && !reported_q[3];
  assign report_count = 2'(dir_report) + 2'(sched_report) + 2'(pwl_report) + 2'(heat_report);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= '0;
    end else if (job_start || report) begin
      reported_q <= job_start ? '0 :
          (reported_q | {heat_report, pwl_report, sched_report, dir_report});
    end
  end

  always_comb begin
    report       = 1'b1;
    report_table = TblSchedDir;
    report_entry = 16'(dir_rd_sched_q);
    if (dir_report) begin
      report_table = TblSchedDir;
    end else if (sched_report) begin
      report_table = TblSched;
      report_entry = 16'(SchedAddrW'(stage3_base_q + 16'(sched_bad_lane)));
    end else if (pwl_report) begin
      report_table = TblPwl;
      report_entry = 16'(stage3_pwl_index_q[pwl_bad_lane]);
    end else if (heat_report) begin
      report_table = TblHeat;
      report_entry = 16'(stage3_transports_q[heat_bad_lane]);
    end else begin
      report = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_valid_q <= 1'b0;
    end else if (report || parity_valid_q) begin
      parity_valid_q <= report;
    end
  end

  always_ff @(posedge clk) begin
    if (report) begin
      parity_count_q <= report_count;
      parity_table_q <= report_table;
      parity_entry_q <= report_entry;
    end
  end

  assign parity_valid = parity_valid_q;
  assign parity_count = parity_count_q;
  assign parity_table = parity_table_q;
  assign parity_entry = parity_entry_q;

endmodule
