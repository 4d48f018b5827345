// Prior generator: walks a window's column blocks and fills one half of the prior buffer.
module lbv_prior_gen
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8,
    parameter int unsigned SlotWords = 160,
    parameter int unsigned MechEntries = 32768,
    parameter int unsigned SchedEntries = 65536,
    parameter int unsigned NumSchedules = 256,
    parameter bit HasHeat = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // start and done
    input  logic sch_pg_start_valid,
    output logic sch_pg_start_ready,
    input  job_t sch_pg_start_job,
    input  logic sch_pg_start_half,
    output logic pg_sch_done,
    output logic pg_sch_done_parity,

    // configuration and tables
    input ctx_cfg_t  [      NumCtx-1:0] regs_pg_cfg,
    input tmpl_dir_t [MaxTemplates-1:0] regs_pg_tmpl,
    input logic      [             3:0] regs_pg_pwl_shift,
    input logic                         regs_all_tbl_valid,
    input tbl_wr_t                      regs_all_tbl,

    // prior reads for the load sweep
    input  logic                eng_pg_rd_en,
    input  logic                eng_pg_rd_half,
    input  logic [   WordW-1:0] eng_pg_rd_word,
    output llr_t [NumBanks-1:0] pg_eng_rd_prior,

    // table parity errors
    output logic           pg_regs_parity_valid,
    output logic    [ 2:0] pg_regs_parity_count,
    output tbl_id_e        pg_regs_parity_table,
    output logic    [15:0] pg_regs_parity_entry
);

  localparam int unsigned GroupW = $clog2(NumBanks / PriorLanes);
  localparam int unsigned SchedIdW = (NumSchedules > 1) ? $clog2(NumSchedules) : 1;

  // MECHANISM PATH
  logic                                                 mech_sched_job_start;
  logic                                                 mech_sched_dir_rd_en;
  logic    [  SchedIdW-1:0]                             mech_sched_dir_rd_sched;
  logic                                                 mech_sched_fill_start;
  logic                                                 mech_sched_fill_half;
  logic                                                 sched_mech_fill_busy;
  logic                                                 sched_mech_fill_done;
  logic                                                 mech_sched_rd_en;
  logic                                                 mech_sched_rd_half;
  logic    [PriorLanes-1:0][MechPerCol-1:0][SchedW-1:0] mech_sched_rd_slot;
  logic    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_idle_sign;
  mag_t    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_idle_mag;
  logic    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_idle_bad;
  logic    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_transport_sign;
  mag_t    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_transport_mag;
  logic    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_transport_bad;
  logic                                                 sched_mech_parity_valid;
  logic    [           1:0]                             sched_mech_parity_count;
  tbl_id_e                                              sched_mech_parity_table;
  logic    [          15:0]                             sched_mech_parity_entry;
  logic    [           3:0]                             mech_lane_stage_en;
  logic    [PriorLanes-1:0][MechPerCol-1:0]             mech_lane_valid;
  logic    [PriorLanes-1:0][MechPerCol-1:0]             mech_lane_sign;
  mag_t    [PriorLanes-1:0][MechPerCol-1:0]             mech_lane_mag;
  logic                                                 mech_buffer_valid;
  logic    [     WordW-1:0]                             mech_buffer_word;
  logic    [    GroupW-1:0]                             mech_buffer_group;
  logic                                                 mech_buffer_half;

  lbv_prior_gen_mech #(
      .NumCtx      (NumCtx),
      .SlotWords   (SlotWords),
      .MechEntries (MechEntries),
      .NumSchedules(NumSchedules),
      .HasHeat     (HasHeat)
  ) u_mech (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sch_pg_start_valid       (sch_pg_start_valid),
      .sch_pg_start_ready       (sch_pg_start_ready),
      .sch_pg_start_job         (sch_pg_start_job),
      .sch_pg_start_half        (sch_pg_start_half),
      .pg_sch_done              (pg_sch_done),
      .pg_sch_done_parity       (pg_sch_done_parity),
      .regs_pg_cfg              (regs_pg_cfg),
      .regs_pg_tmpl             (regs_pg_tmpl),
      .regs_all_tbl_valid       (regs_all_tbl_valid),
      .regs_all_tbl             (regs_all_tbl),
      .mech_sched_job_start     (mech_sched_job_start),
      .mech_sched_dir_rd_en     (mech_sched_dir_rd_en),
      .mech_sched_dir_rd_sched  (mech_sched_dir_rd_sched),
      .mech_sched_fill_start    (mech_sched_fill_start),
      .mech_sched_fill_half     (mech_sched_fill_half),
      .sched_mech_fill_busy     (sched_mech_fill_busy),
      .sched_mech_fill_done     (sched_mech_fill_done),
      .mech_sched_rd_en         (mech_sched_rd_en),
      .mech_sched_rd_half       (mech_sched_rd_half),
      .mech_sched_rd_slot       (mech_sched_rd_slot),
      .sched_mech_idle_sign     (sched_mech_idle_sign),
      .sched_mech_idle_mag      (sched_mech_idle_mag),
      .sched_mech_idle_bad      (sched_mech_idle_bad),
      .sched_mech_transport_sign(sched_mech_transport_sign),
      .sched_mech_transport_mag (sched_mech_transport_mag),
      .sched_mech_transport_bad (sched_mech_transport_bad),
      .sched_mech_parity_valid  (sched_mech_parity_valid),
      .sched_mech_parity_count  (sched_mech_parity_count),
      .sched_mech_parity_table  (sched_mech_parity_table),
      .sched_mech_parity_entry  (sched_mech_parity_entry),
      .mech_lane_stage_en       (mech_lane_stage_en),
      .mech_lane_valid          (mech_lane_valid),
      .mech_lane_sign           (mech_lane_sign),
      .mech_lane_mag            (mech_lane_mag),
      .mech_buffer_valid        (mech_buffer_valid),
      .mech_buffer_word         (mech_buffer_word),
      .mech_buffer_group        (mech_buffer_group),
      .mech_buffer_half         (mech_buffer_half),
      .pg_regs_parity_valid     (pg_regs_parity_valid),
      .pg_regs_parity_count     (pg_regs_parity_count),
      .pg_regs_parity_table     (pg_regs_parity_table),
      .pg_regs_parity_entry     (pg_regs_parity_entry)
  );

  // SCHEDULE PATH
  lbv_prior_gen_sched #(
      .SchedEntries(SchedEntries),
      .NumSchedules(NumSchedules),
      .HasHeat     (HasHeat)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_all_tbl_valid(regs_all_tbl_valid),
      .regs_all_tbl      (regs_all_tbl),
      .job_start         (mech_sched_job_start),
      .job_pwl_shift     (regs_pg_pwl_shift),
      .job_bank          (sch_pg_start_job.tbl_bank),
      .dir_rd_en         (mech_sched_dir_rd_en),
      .dir_rd_sched      (mech_sched_dir_rd_sched),
      .fill_start        (mech_sched_fill_start),
      .fill_half         (mech_sched_fill_half),
      .fill_busy         (sched_mech_fill_busy),
      .fill_done         (sched_mech_fill_done),
      .rd_en             (mech_sched_rd_en),
      .rd_half           (mech_sched_rd_half),
      .rd_slot           (mech_sched_rd_slot),
      .rd_idle_sign      (sched_mech_idle_sign),
      .rd_idle_mag       (sched_mech_idle_mag),
      .rd_idle_bad       (sched_mech_idle_bad),
      .rd_transport_sign (sched_mech_transport_sign),
      .rd_transport_mag  (sched_mech_transport_mag),
      .rd_transport_bad  (sched_mech_transport_bad),
      .parity_valid      (sched_mech_parity_valid),
      .parity_count      (sched_mech_parity_count),
      .parity_table      (sched_mech_parity_table),
      .parity_entry      (sched_mech_parity_entry)
  );

  // MERGE LANES (stages 5 to 8)
  llr_t [PriorLanes-1:0] lane_buffer_prior;

  for (genvar l = 0; l < PriorLanes; l++) begin : g_lane
    lbv_prior_gen_lane u_lane (
        .clk       (clk),
        .stage_en  (mech_lane_stage_en),
        .mech_valid(mech_lane_valid[l]),
        .mech_sign (mech_lane_sign[l]),
        .mech_mag  (mech_lane_mag[l]),
        .prior     (lane_buffer_prior[l])
    );
  end : g_lane

  // PRIOR BUFFER
  lbv_prior_gen_buffer #(
      .SlotWords(SlotWords)
  ) u_buffer (
      .clk              (clk),
      .mech_buffer_valid(mech_buffer_valid),
      .mech_buffer_word (mech_buffer_word),
      .mech_buffer_group(mech_buffer_group),
      .mech_buffer_half (mech_buffer_half),
      .lane_buffer_prior(lane_buffer_prior),
      .eng_pg_rd_en     (eng_pg_rd_en),
      .eng_pg_rd_half   (eng_pg_rd_half),
      .eng_pg_rd_word   (eng_pg_rd_word),
      .pg_eng_rd_prior  (pg_eng_rd_prior)
  );

endmodule
