// Shared widths, formats and unit-to-unit transfer types of the decoder.
package lbv_pkg;

  // Not every unit uses every size and format below, and the package is
  // linted with each unit alone.
  /* verilator lint_off UNUSEDPARAM */

  // ARRAY STRUCTURE (never reduced)
  localparam int unsigned NumBanks = 128;
  localparam int unsigned BankW = 7;
  localparam int unsigned NumCnp = 8;
  localparam int unsigned CnpLanes = 16;
  localparam int unsigned SegLanes = 8;
  localparam int unsigned NumLanes = NumCnp * CnpLanes;
  localparam int unsigned MaxRowDeg = 32;
  localparam int unsigned MaxColDeg = 8;
  localparam int unsigned BenesStages = 2 * BankW - 1;  // 13
  localparam int unsigned BenesSwitches = NumBanks / 2;  // 64 per stage
  localparam int unsigned BenesBits = BenesStages * BenesSwitches;  // 832
  localparam int unsigned PriorLanes = 16;
  localparam int unsigned MechPerCol = 4;

  // FULL-SIZE CAPACITIES (test builds override the top-level parameters)
  localparam int unsigned MaxCtx = 8;
  localparam int unsigned MaxSlotWords = 160;  // words per bank
  localparam int unsigned MaxRows = 4096;
  localparam int unsigned MaxDetPerRound = 512;
  localparam int unsigned MaxRounds = 32;  // W
  localparam int unsigned MaxTemplates = 16;
  localparam int unsigned MaxRecords = 768;
  localparam int unsigned MaxCsWords = 512;  // check-state words per CNP
  localparam int unsigned MaxSchedules = 256;
  localparam int unsigned MaxLegs = 5;
  localparam int unsigned NumObs = 64;
  localparam int unsigned RingBeats = 128;  // detector ring per context, 64-bit beats
  localparam int unsigned DetVecBits = 4096;
  localparam int unsigned MaxMechEntries = 32768;
  localparam int unsigned MaxObsEntries = 4096;
  localparam int unsigned MaxBndEntries = 4096;
  localparam int unsigned NumPositions = 18;  // 9 positions x round parity

  // FIELD WIDTHS
  localparam int unsigned CtxW = 3;
  localparam int unsigned WordW = 8;  // word address inside a bank
  localparam int unsigned SlotW = WordW + BankW;  // column slot = word * 128 + bank
  localparam int unsigned RowW = 12;  // rows of a template
  localparam int unsigned WinRowW = 13;  // rows of a window, up to 4,096
  localparam int unsigned DetW = 9;  // detector index inside a round
  localparam int unsigned WinDetW = 12;  // detector bit inside the window vector
  localparam int unsigned RoundW = 16;  // experiment round number
  localparam int unsigned RoundIdxW = 5;  // round position inside a window
  localparam int unsigned RoundCntW = 6;  // 0..32 rounds
  localparam int unsigned OffsetW = 2;  // round back-offset of a column block
  localparam int unsigned SchedW = 8;
  localparam int unsigned TmplW = 4;
  localparam int unsigned RecW = 10;
  localparam int unsigned CsSlotW = 9;
  localparam int unsigned EdgeW = 5;
  localparam int unsigned IterW = 8;
  localparam int unsigned LegW = 3;
  localparam int unsigned SeqW = 16;
  localparam int unsigned ExpTagW = 4;
  localparam int unsigned RingAddrW = 7;
  localparam int unsigned BprW = 4;  // payload beats per round, 1..8
  localparam int unsigned DeadlineW = 32;
  localparam int unsigned WeightW = 24;
  localparam int unsigned MechIdxW = 15;

  // NUMBER FORMATS
  localparam int unsigned LlrW = 8;  // messages and priors, 3 fraction bits
  localparam int unsigned PostW = 10;  // posteriors, 3 fraction bits
  localparam int unsigned MagW = 7;
  localparam int unsigned GammaW = 6;  // memory weight, 5 fraction bits
  localparam int unsigned GammaFrac = 5;
  localparam int unsigned AlphaW = 5;  // normalization, 4 fraction bits
  localparam int unsigned AlphaFrac = 4;
  localparam int unsigned BetaW = 4;  // offset in LSBs
  localparam int signed LlrMax = 127;
  localparam int signed PostMax = 511;

  typedef logic signed [LlrW-1:0] llr_t;
  typedef logic signed [PostW-1:0] post_t;
  typedef logic [MagW-1:0] mag_t;
  typedef logic signed [GammaW-1:0] gamma_t;

  // PIPELINE LATENCIES (issue to bank write is their sum)
  localparam int unsigned LatPostRd = 1;  // bank RAM read
  localparam int unsigned LatMemTerm = 2;  // gamma x P and P'
  localparam int unsigned LatBenes = 3;  // each network
  localparam int unsigned LatCnp = 8;  // lanes in to R_new and Q out
  localparam int unsigned LatVnuLane = 1;  // P_new and flip
  localparam int unsigned LatBankWr = 1;  // write register
  localparam int unsigned LatPipe = LatPostRd + LatMemTerm + LatBenes + LatCnp + LatVnuLane
                                    + LatBenes + LatBankWr;

  // GRAPH RECORD AS STORED (see the interface specification, graph format)
  typedef struct packed {
    logic              valid;
    logic [OffsetW-1:0] offset;
    logic [WordW-1:0]  word;
  } rec_bank_t;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic [CsSlotW-1:0] slot;
    logic [DetW-1:0]    det;
  } rec_seg_t;

  typedef struct packed {
    logic          pair;  // two rows of up to 8 edges
    rec_seg_t [1:0] seg;
  } rec_cnp_t;

  typedef struct packed {
    logic                      group_last;
    rec_cnp_t [NumCnp-1:0]     cnp;
    logic [BenesBits-1:0]      benes;
    rec_bank_t [NumBanks-1:0]  bank;
  } graph_rec_t;

  localparam int unsigned GraphRecBits = $bits(graph_rec_t);
  localparam int unsigned GraphRecWords = (GraphRecBits + 31) / 32;

  // TEMPLATE DIRECTORY ENTRY
  typedef struct packed {
    logic [MechIdxW-1:0] col_base;  // first entry in the mechanism and column-commit pools
    logic [CsSlotW-1:0]  cs_words;  // check-state words per CNP used by one round
    logic [RowW-1:0]     rows;
    logic [WordW-1:0]    words;  // column block size in words
    logic [RecW-1:0]     rec_count;
    logic [RecW-1:0]     rec_base;
  } tmpl_dir_t;

  // ISSUED RECORD (stitched, one per cycle into the pipeline)
  typedef struct packed {
    logic             valid;
    logic [WordW-1:0] word;
  } bank_addr_t;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic [CsSlotW-1:0] slot;
    logic               syn;  // detector bit, used in the first iteration of a leg
  } seg_ctl_t;

  typedef struct packed {
    logic          pair;
    seg_ctl_t [1:0] seg;
  } cnp_ctl_t;

  // POST-PROCESSOR PASSES (see the interface specification, Post-processor)
  typedef enum logic [1:0] {
    PassNone   = 2'd0,  // a BP iteration
    PassMark   = 2'd1,  // rows of residual 1 mark their unmarked columns, generation 0
    PassGather = 2'd2,  // rows that read an indexed column form their matrix rows
    PassGrow   = 2'd3   // rows that read a generation-0 column mark the rest, generation 1
  } osd_pass_e;

  typedef struct packed {
    osd_pass_e         pass;
    logic              first_iter;  // R_old is zero, syndrome from the detector vector
    logic              iter_parity;
    logic              group_last;
    logic [LegW-1:0]   leg;
  } issue_flags_t;

  typedef struct packed {
    issue_flags_t               flags;
    cnp_ctl_t [NumCnp-1:0]      cnp;
    logic [BenesBits-1:0]       benes;
    bank_addr_t [NumBanks-1:0]  bank;
  } issue_rec_t;

  // BANK AND LANE BEATS
  typedef struct packed {
    post_t post;
    logic  tag;
  } post_word_t;

  typedef struct packed {
    logic  valid;
    logic  sign_stored;
    post_t post;  // P' after the memory term
  } lane_rd_t;

  typedef struct packed {
    logic  valid;
    post_t post;
  } lane_wr_t;

  typedef struct packed {
    logic  valid;
    logic  satisfied;  // parity of stored signs and syndrome was even at read
    logic  last;  // the row ends in this record
  } seg_result_t;

  // POST-PROCESSOR FORMATS
  localparam int unsigned OsdCols = 128;  // indexed columns per window
  localparam int unsigned OsdColW = 7;
  localparam int unsigned OsdRows = 256;  // system rows per window
  localparam int unsigned OsdRowW = 8;
  localparam int unsigned OsdRelW = 8;  // reliability min(|P|, 255)
  localparam int unsigned OsdRowPorts = 2 * NumCnp;  // rows gathered per cycle

  // A marked posterior word: the iteration tag equals the mark parity and the
  // posterior bits hold these fields. The hard decision stays in the sign bit.
  typedef struct packed {
    logic              sign;  // hard decision
    logic              gen;  // generation of the mark
    logic [OsdRelW-1:0] rel_idx;  // reliability; after the column's index walk, its index
  } osd_word_t;

  // Column table entry, written by an index walk in index order
  typedef struct packed {
    logic [WordW-1:0]  word;
    logic [BankW-1:0]  bank;
    logic              sign;  // hard decision when indexed
    logic              gen;
    logic [OsdRelW-1:0] rel;
  } osd_col_t;

  // A gathered row: the indexed columns it reads and its residual
  typedef struct packed {
    logic [OsdCols-1:0] cols;
    logic               resid;
  } osd_row_t;

  // ENGINE SEQUENCER TO VNU
  // A sweep is taken in the cycle of its start, with its ranges
  typedef struct packed {
    logic           start;
    logic           leg_end;
    logic           restart;
    logic [WordW:0] export_words;  // also the range of the post-processor steps
    logic           export_zero;
    logic [1:0]     export_sol;
    logic [WordW:0] load_words;
    logic           load_half;
  } sweep_cmd_t;

  typedef struct packed {
    logic                      done;
    logic                      weight_valid;
    logic signed [WeightW-1:0] weight;
  } sweep_status_t;

  typedef struct packed {
    logic mark_parity;
    logic clear_start;
    logic walk_start;
    logic walk_gen;
    logic flip_start;
  } osd_step_t;

  typedef struct packed {
    logic clear_done;
    logic walk_done;
    logic walk_overflow;
  } osd_step_status_t;

  // WINDOW OUTCOME (engine sequencer to its event report, one cycle)
  typedef struct packed {
    logic            done;
    logic [LegW-1:0] legs;
    logic            unconverged;
    logic            graph_error;
    logic            osd;
    logic            osd_solved;
    logic            osd_overflow;
    logic            osd_failed;
  } window_outcome_t;

  // JOBS
  typedef struct packed {
    logic aborted;
    logic truncated;
    logic exp_first;  // window starts with the experiment's first round
    logic exp_last;  // window ends with the experiment's final round
  } job_flags_t;

  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [ExpTagW-1:0]   exp_tag;
    logic [SeqW-1:0]      win_seq;
    logic [RoundW-1:0]    first_round;
    logic [RoundCntW-1:0] rounds;
    logic [RoundCntW-1:0] commit;
    logic [RingAddrW-1:0] ring_base;  // ring beat of the window's first round
    logic [BprW-1:0]      bpr;
    job_flags_t           flags;
    logic [DeadlineW-1:0] deadline;
    logic                 tbl_bank;  // bank of the banked tables, latched at formation
    logic [MaxRounds-1:0][SchedW-1:0] sched;  // schedule ID of each round
  } job_t;

  // DECODE SUMMARY (engine to commit, through the scheduler)
  typedef struct packed {
    logic                      converged;
    logic                      osd;  // solved by the post-processor
    logic                      osd_overflow;
    logic                      osd_failed;
    logic                      graph_error;
    logic                      parity_error;
    logic [IterW-1:0]          iterations;
    logic [LegW-1:0]           legs;
    logic signed [WeightW-1:0] weight;
  } dec_sum_t;

  // RING FREE (scheduler to ingest)
  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [ExpTagW-1:0]   exp_tag;
    logic [RingAddrW-1:0] upto;  // first ring beat still in use
  } ring_free_t;

  typedef struct packed {
    logic                 open;
    logic [2:0]           last_error;
    logic [RoundW-1:0]    expected_round;
    logic [SeqW-1:0]      win_seq;
    logic [ExpTagW-1:0]   exp_tag;
  } ctx_status_t;

  // CARRY FROM COMMIT TO INGEST
  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic [ExpTagW-1:0] exp_tag;
    logic [RoundW-1:0]  round;  // target round number
    logic [2:0]         beat;
    logic [63:0]        bits;
    logic               done;  // last beat of this window's carry; bits and round unused when only_done
    logic               only_done;
  } carry_t;

  // INGEST EVENT (parser to ring writer)
  // A round commit unless trunc or aborted is set. The one-hot context and the
  // room and beat fields are decoded before the event queue, for the ring.
  typedef struct packed {
    logic                 trunc;
    logic                 aborted;
    logic [CtxW-1:0]      ctx;
    logic [MaxCtx-1:0]    ctx_hot;
    logic                 first;
    logic                 final_round;
    logic [RoundW-1:0]    round;
    logic [SchedW-1:0]    sched;
    logic [DeadlineW-1:0] stamp;  // cycle of the round's tlast
    logic [ExpTagW-1:0]   tag;
    logic [BprW-1:0]      bpr;
    logic [7:0]           bpr_hot;  // one-hot, bit k for k + 1 beats
    logic [BprW-1:0]      beat_last;
    logic                 one_beat;
    logic [RoundCntW-1:0] rounds;
    logic [RoundCntW-1:0] commit;
    logic                 buffer;  // staging buffer that holds the payload
  } ing_evt_t;

  // RESULT HEADER (first beat of a result packet)
  typedef struct packed {
    logic [SeqW-1:0]      win_seq;
    logic [RoundW-1:0]    first_round;
    logic [2:0]           reserved;
    logic                 osd_failed;
    logic                 osd_overflow;
    logic                 osd;
    logic [RoundCntW-1:0] commit;
    logic                 exp_last;
    logic [LegW-1:0]      legs;
    logic [IterW-1:0]     iterations;
    logic                 parity_error;
    logic                 graph_error;
    logic                 aborted;
    logic                 truncated;
    logic                 converged;
    logic [CtxW-1:0]      ctx;
  } res_hdr_t;

  // SYNDROME HEADER (first beat of a round packet)
  typedef struct packed {
    logic [31:0]       reserved;
    logic [RoundW-1:0] round;
    logic [SchedW-1:0] sched;
    logic [2:0]        reserved_flags;
    logic              final_round;
    logic              first_round;
    logic [CtxW-1:0]   ctx;
  } syn_hdr_t;

  // TABLE BUS
  typedef enum logic [4:0] {
    TblGraph   = 5'd0,
    TblTmplDir = 5'd1,
    TblMech    = 5'd2,
    TblColCmt  = 5'd3,
    TblObs     = 5'd4,
    TblBnd     = 5'd5,
    TblLeg     = 5'd6,
    TblSched   = 5'd7,
    TblSchedDir = 5'd8,
    TblPwl     = 5'd9,
    TblHeat    = 5'd10
  } tbl_id_e;

  // A table-bus write carries one to four consecutive words of a load, one DMA
  // beat. Valid lanes start at lane 0, and lane k+1 holds the word after lane k,
  // which is word 0 of the next entry when lane k is the last word of its entry.
  localparam int unsigned TblLanes = 4;

  typedef struct packed {
    logic [15:0] entry;
    logic [6:0]  word;  // 32-bit word inside the entry
    logic        last;  // last word of the entry: the entry is written
    logic [31:0] data;
    logic        parity;  // even parity over data
  } tbl_lane_t;

  typedef struct packed {
    tbl_id_e                  table_id;
    logic                     bank;  // banked tables only
    logic [TblLanes-1:0]      valid;
    tbl_lane_t [TblLanes-1:0] lane;
  } tbl_wr_t;

  // DESCRIPTOR QUEUE AND DMA
  localparam int unsigned DescDepth = 16;
  localparam int unsigned DmaMaxBurst = 256;  // beats, never across 4 KB
  localparam int unsigned DmaMaxOutstanding = 2;  // bursts

  typedef enum logic [1:0] {
    DescNone = 2'd0,
    DescLoad = 2'd1,
    DescSwap = 2'd2
  } desc_kind_e;

  typedef enum logic [1:0] {
    DescStatusNone    = 2'd0,
    DescStatusDone    = 2'd1,
    DescStatusError   = 2'd2,
    DescStatusRefused = 2'd3
  } desc_status_e;

  typedef struct packed {
    logic [1:0]        kind;  // desc_kind_e, any other value is refused
    logic [4:0]        table_id;
    logic              bank;
    logic [MaxCtx-1:0] ctx_mask;  // swap
    logic [15:0]       first;  // first entry of a load
    logic [15:0]       count;  // entries of a load
    logic [31:0]       addr;  // source byte address of a load, 16-byte aligned
    logic [15:0]       seq;
  } desc_t;

  // A load handed from the queue to the DMA, already checked
  typedef struct packed {
    tbl_id_e     table_id;
    logic        bank;
    logic [15:0] first;
    logic [6:0]  entry_words;  // 32-bit words per entry
    logic [23:0] total_words;
    logic [31:0] addr;
  } dma_req_t;

  typedef struct packed {
    desc_status_e status;
    logic [15:0]  seq;
  } desc_done_t;

  // STATUS EVENTS (units to registers, one cycle each)
  typedef struct packed {
    logic       result;
    logic       bad_packet;
    logic       decode_cycle;
    logic       record;
    logic [7:0] edges;
    logic       stall;
    logic       idle_prior;
    logic       idle_ingest;
    logic       idle_carry;
    logic       first_prior;  // one cycle of the first window's prior latency
    logic       window;
    logic       iteration;
    logic [LegW-1:0] legs;  // legs run by a window, with its window event
    logic       unconverged;  // with the window event
    logic       osd_window;  // with the window event: the window ran the post-processor
    logic       osd_solved;
    logic       osd_overflow;
    logic       osd_failed;
    logic       osd_cycle;  // one cycle of the post-processor
    logic       dma_beat;
    logic       graph_error;
    logic       parity_error;
    tbl_id_e    parity_table;
    logic [15:0] parity_entry;
  } events_t;

  // MECHANISMS
  typedef enum logic [1:0] {
    MechNone      = 2'd0,
    MechStatic    = 2'd1,
    MechIdle      = 2'd2,
    MechTransport = 2'd3
  } mech_kind_e;

  typedef struct packed {
    mech_kind_e  kind;
    logic [7:0]  arg;  // static LLR or ion slot
  } mech_t;

  typedef struct packed {
    mech_t [MechPerCol-1:0] mech;  // mech[0] is merged first
  } mech_entry_t;

  // COLUMN COMMIT ENTRY
  typedef struct packed {
    logic [3:0]  bnd_count;
    logic [11:0] bnd_start;
    logic [3:0]  obs_count;
    logic [11:0] obs_start;
  } col_cmt_t;

  typedef struct packed {
    logic [1:0]      delta;  // target round minus the column's round, 1..3
    logic [DetW-1:0] det;
  } bnd_entry_t;

  // PER-CONTEXT CONFIGURATION
  typedef struct packed {
    logic                         enable;
    logic [RoundCntW-1:0]         rounds;  // W
    logic [RoundCntW-1:0]         commit;  // C
    logic [9:0]                   dets;  // M
    logic [1:0]                   phases;  // P, 2 or 3
    logic [IterW-1:0]             max_iter;
    logic [DeadlineW-1:0]         budget;
    logic [NumPositions*TmplW-1:0] pos_map;
  } ctx_cfg_t;

  // ERROR CAUSES
  typedef enum logic [2:0] {
    ErrNone         = 3'd0,
    ErrCtxDisabled  = 3'd1,
    ErrSequence     = 3'd2,
    ErrLength       = 3'd3,
    ErrFirstMid     = 3'd4,
    ErrRingOverflow = 3'd5
  } ingest_err_e;

  // ROUND POSITIONS
  typedef enum logic [1:0] {
    StartInterior = 2'd0,
    StartWindow   = 2'd1,
    StartExp      = 2'd2
  } start_kind_e;

  typedef enum logic [1:0] {
    EndNotLast = 2'd0,
    EndWindow  = 2'd1,
    EndExp     = 2'd2
  } end_kind_e;

  function automatic logic [4:0] round_position(input logic [RoundIdxW-1:0] index,
                                                input logic [RoundCntW-1:0] rounds,
                                                input logic exp_first, input logic exp_last);
    logic [1:0] start_kind;
    logic [1:0] end_kind;
    start_kind = (index != '0) ? StartInterior : (exp_first ? StartExp : StartWindow);
    end_kind = ({1'b0, index} != rounds - 1'b1) ? EndNotLast : (exp_last ? EndExp : EndWindow);
    return 5'(start_kind) * 5'd3 + 5'(end_kind) + (index[0] ? 5'd9 : 5'd0);
  endfunction

  function automatic logic [TmplW-1:0] pos_template(input logic [NumPositions*TmplW-1:0] pos_map,
                                                    input logic [4:0] position);
    return pos_map[position*TmplW+:TmplW];
  endfunction

  // ARITHMETIC
  function automatic llr_t sat_llr(input logic signed [15:0] value);
    if (value > 16'sd127) return llr_t'(8'sd127);
    if (value < -16'sd127) return llr_t'(-8'sd127);
    return llr_t'(value);
  endfunction

  function automatic post_t sat_post(input logic signed [15:0] value);
    if (value > 16'sd511) return post_t'(10'sd511);
    if (value < -16'sd511) return post_t'(-10'sd511);
    return post_t'(value);
  endfunction

  function automatic logic even_parity(input logic [31:0] data);
    return ^data;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
