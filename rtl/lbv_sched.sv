// Context scheduler: per-context job queues, prior and detector preparation, decode and commit order.
module lbv_sched
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx   = 8,
    parameter int unsigned JobDepth = 4   // queued jobs per context
) (
    input logic clk,
    input logic rst_n,

    // formed windows
    input  logic                        ing_sch_job_valid,
    output logic                        ing_sch_job_ready,
    input  job_t                        ing_sch_job,
    input  logic [NumCtx-1:0]           ing_sch_carry_wait,
    input  logic [NumCtx-1:0][SeqW-1:0] ing_sch_carry_seq,
    input  logic [NumCtx-1:0]           regs_sch_abort,

    // structural update
    input  logic regs_sch_struct_req,
    output logic sch_regs_struct_grant,

    // results sent, with the bank each window held
    output logic sch_regs_win_done_valid,
    output logic sch_regs_win_done_bank,

    // prior generation
    output logic sch_pg_start_valid,
    input  logic sch_pg_start_ready,
    output job_t sch_pg_start_job,
    output logic sch_pg_start_half,
    input  logic pg_sch_done,
    input  logic pg_sch_done_parity,

    // detector load
    output logic sch_eng_load_valid,
    input  logic sch_eng_load_ready,
    output job_t sch_eng_load_job,
    output logic sch_eng_load_buf,
    output logic sch_eng_load_hold,
    output logic sch_eng_load_cancel,
    input  logic eng_sch_loaded,

    // decode
    output logic           sch_eng_start_valid,
    input  logic           sch_eng_start_ready,
    output job_t           sch_eng_start_job,
    output logic           sch_eng_start_half,
    output logic           sch_eng_start_buf,
    output logic     [1:0] sch_eng_start_sol,
    input  logic           eng_sch_done_valid,
    input  dec_sum_t       eng_sch_done_sum,

    // commit
    output logic           sch_cmt_start_valid,
    input  logic           sch_cmt_start_ready,
    output job_t           sch_cmt_start_job,
    output dec_sum_t       sch_cmt_start_sum,
    output logic     [1:0] sch_cmt_start_sol,
    input  logic           cmt_sch_done,

    // ring frees and events
    output logic       sch_ing_free_valid,
    output ring_free_t sch_ing_free,
    output events_t    sch_regs_events
);

  localparam int unsigned CtxSelW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned CtxSlots = 1 << CtxSelW;
  localparam int unsigned PtrW = (JobDepth > 1) ? $clog2(JobDepth) : 1;
  localparam int unsigned JobAddrW = CtxSelW + PtrW;
  // A job still waiting for its decode and the window that the ingest reports waiting for its
  // carry are fewer than 2^(TagW-1) windows apart, so the low bits of the sequence number name
  // the job and tell whether it comes after the reported one.
  localparam int unsigned TagW = PtrW + 2;
  localparam int unsigned SolBufs = 4;
  localparam int unsigned SolW = 2;

  typedef struct packed {
    logic                 valid;
    logic                 held;      // formed ahead of a carry not yet applied
    logic [DeadlineW-1:0] deadline;
  } head_t;

  typedef struct packed {
    logic               valid;
    logic [CtxSelW-1:0] ctx;
  } choice_t;

  // A head that waits for its carry goes after every head that does not. Deadlines compare
  // modulo 2^32. Low holds the lower contexts and keeps a tie. High is earlier when the top bit
  // of high - low is set and the other bits are not all zero: two deadlines exactly 2^31 apart
  // are each earlier than the other, and count as a tie. The zero check compares the deadlines
  // directly, to keep it off the subtractor's carry chain.
  function automatic logic low_first(input head_t low, input head_t high);
    logic [DeadlineW-1:0] ahead;
    logic                 apart;  // the deadlines differ below the top bit
    logic                 high_earlier;
    ahead = high.deadline - low.deadline;
    apart = (high.deadline[DeadlineW-2:0] != low.deadline[DeadlineW-2:0]);
    high_earlier = ahead[DeadlineW-1] && apart;
    if (!high.valid) return 1'b1;
    if (!low.valid) return 1'b0;
    if (low.held != high.held) return high.held;
    return !high_earlier;
  endfunction

  // JOB QUEUES
  logic [NumCtx-1:0][PtrW:0] wr_ptr_q;
  logic [NumCtx-1:0][PtrW:0] rd_ptr_q;
  logic [NumCtx-1:0][JobDepth-1:0] entry_aborted_q;
  logic [NumCtx-1:0][JobDepth-1:0][DeadlineW-1:0] entry_deadline_q;
  logic [NumCtx-1:0][JobDepth-1:0][TagW-1:0] entry_tag_q;
  logic [NumCtx-1:0][DeadlineW-1:0] head_deadline_q;  // copy of the entry at rd_ptr_q
  logic [NumCtx-1:0][TagW-1:0] head_tag_q;
  logic [NumCtx-1:0][JobDepth-1:0] entry_first_q;  // the job starts its experiment
  logic [NumCtx-1:0] head_first_q;
  logic [NumCtx-1:0] queue_empty;
  logic [NumCtx-1:0] queue_full;
  logic [CtxSelW-1:0] push_ctx;
  logic push;
  logic pop;
  logic [CtxSelW-1:0] pop_ctx;

  assign push_ctx = CtxSelW'(ing_sch_job.ctx);

  for (genvar c = 0; c < NumCtx; c++) begin : g_queue_state
    assign queue_empty[c] = (wr_ptr_q[c] == rd_ptr_q[c]);
    assign queue_full[c] = (wr_ptr_q[c][PtrW-1:0] == rd_ptr_q[c][PtrW-1:0]) &&
        (wr_ptr_q[c][PtrW] != rd_ptr_q[c][PtrW]);
  end : g_queue_state

  assign ing_sch_job_ready = !queue_full[push_ctx];
  assign push = ing_sch_job_valid && ing_sch_job_ready;

  for (genvar c = 0; c < NumCtx; c++) begin : g_queue
    logic push_here;
    logic pop_here;
    // The push of this context is formed from its own full flag, the same as push && context
    // c, so that the ready's select by context stays off the enables of its entries.
    assign push_here = ing_sch_job_valid && (push_ctx == CtxSelW'(c)) && !queue_full[c];
    assign pop_here  = pop && (pop_ctx == CtxSelW'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q[c] <= '0;
      end else if (push_here) begin
        wr_ptr_q[c] <= wr_ptr_q[c] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q[c] <= '0;
      end else if (pop_here) begin
        rd_ptr_q[c] <= rd_ptr_q[c] + 1'b1;
      end
    end

    // The head registers take the entry that the pointers name after this cycle, so the pair
    // compare starts from flops. While that entry is the one a push would write, they take the
    // offered job whether or not it is pushed, to keep the push off their enable. Without the
    // push the queue is empty and the copy is not read.
    // The entries at the read pointer and after it are both selected ahead of the pop, which
    // then only picks between them, because the pop reaches the heads of every context late.
    logic [     PtrW-1:0] next_ptr;
    logic                 stay_is_tail;  // the entry at the read pointer is the tail
    logic                 next_is_tail;  // the entry after it is
    logic                 head_load;
    logic [DeadlineW-1:0] stay_deadline;
    logic [DeadlineW-1:0] next_deadline;
    logic [     TagW-1:0] stay_tag;
    logic [     TagW-1:0] next_tag;
    logic                 stay_first;
    logic                 next_first;

    assign next_ptr = rd_ptr_q[c][PtrW-1:0] + 1'b1;
    assign stay_is_tail = (wr_ptr_q[c] == rd_ptr_q[c]);
    assign next_is_tail = (wr_ptr_q[c] == rd_ptr_q[c] + 1'b1);
    assign head_load = pop_here || stay_is_tail;

    assign stay_deadline = stay_is_tail ? ing_sch_job.deadline :
        entry_deadline_q[c][rd_ptr_q[c][PtrW-1:0]];
    assign next_deadline = next_is_tail ? ing_sch_job.deadline : entry_deadline_q[c][next_ptr];
    assign stay_tag = stay_is_tail ? ing_sch_job.win_seq[TagW-1:0] :
        entry_tag_q[c][rd_ptr_q[c][PtrW-1:0]];
    assign next_tag = next_is_tail ? ing_sch_job.win_seq[TagW-1:0] : entry_tag_q[c][next_ptr];
    assign stay_first = stay_is_tail ? ing_sch_job.flags.exp_first :
        entry_first_q[c][rd_ptr_q[c][PtrW-1:0]];
    assign next_first = next_is_tail ? ing_sch_job.flags.exp_first : entry_first_q[c][next_ptr];

    always_ff @(posedge clk) begin
      if (head_load) begin
        head_deadline_q[c] <= pop_here ? next_deadline : stay_deadline;
        head_tag_q[c]      <= pop_here ? next_tag : stay_tag;
        head_first_q[c]    <= pop_here ? next_first : stay_first;
      end
    end

    for (genvar e = 0; e < JobDepth; e++) begin : g_entry
      logic push_entry;
      assign push_entry = push_here && (wr_ptr_q[c][PtrW-1:0] == PtrW'(e));

      // An abort marks every job the context has queued, including one arriving in the same cycle.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_aborted_q[c][e] <= 1'b0;
        end else if (push_entry || regs_sch_abort[c]) begin
          entry_aborted_q[c][e] <= regs_sch_abort[c] || ing_sch_job.flags.aborted ||
              (!push_entry && entry_aborted_q[c][e]);
        end
      end

      always_ff @(posedge clk) begin
        if (push_entry) begin
          entry_deadline_q[c][e] <= ing_sch_job.deadline;
          entry_tag_q[c][e]      <= ing_sch_job.win_seq[TagW-1:0];
          entry_first_q[c][e]    <= ing_sch_job.flags.exp_first;
        end
      end
    end : g_entry
  end : g_queue

  logic [JobAddrW-1:0] job_rd_addr;
  job_t                job_rd;

  assign job_rd_addr = {pop_ctx, rd_ptr_q[pop_ctx][PtrW-1:0]};

  lbv_ram_1r1w #(
      .Depth(CtxSlots * JobDepth),
      .Width($bits(job_t))
  ) u_job_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr({push_ctx, wr_ptr_q[push_ctx][PtrW-1:0]}),
      .wr_data(ing_sch_job),
      .rd_en  (pop),
      .rd_addr(job_rd_addr),
      .rd_data(job_rd)
  );

  // PICK
  // The heads of the queues are compared in a tree whose left branch holds the lower
  // contexts, and the choice is registered and popped. The job RAM output then holds the job
  // until its decode starts. Every pair of heads is compared at once and the outcomes are
  // registered, and the tree then only selects among registered bits. The tree therefore
  // sees the heads of the cycle before. The pick never sees that lag: after a pop no pick
  // happens until the popped job's decode has started.
  logic                                    admit_hold;
  logic                                    pick_valid_q;
  logic    [   CtxSelW-1:0]                pick_ctx_q;
  logic                                    prep_valid_q;
  logic                                    pick;
  logic    [    NumCtx-1:0]                head_valid;
  logic    [    NumCtx-1:0]                head_held;
  head_t   [  CtxSlots-1:0]                head;
  logic    [  CtxSlots-1:0][ CtxSlots-1:0] low_first_d;  // row: lower context
  logic    [  CtxSlots-1:0][ CtxSlots-1:0] low_first_q;
  logic    [  CtxSlots-1:0]                head_valid_q;
  choice_t [2*CtxSlots-1:1]                node;

  // The ingest reports the oldest window waiting for its carry. Every later window that does not
  // start an experiment waits too, because the window before it cannot have committed, so a head
  // is held when it is the reported window or comes after it without starting an experiment.
  for (genvar c = 0; c < NumCtx; c++) begin : g_head
    logic [TagW-1:0] head_after;
    assign head_valid[c] = !queue_empty[c];
    assign head_after = head_tag_q[c] - ing_sch_carry_seq[c][TagW-1:0];
    assign head_held[c] = ing_sch_carry_wait[c] &&
        ((head_after == '0) || (!head_after[TagW-1] && !head_first_q[c]));
  end : g_head

  always_comb begin
    for (int c = 0; c < CtxSlots; c++) begin
      head[c] = '0;
      if (c < NumCtx) begin
        head[c].valid    = head_valid[c];
        head[c].held     = head_held[c];
        head[c].deadline = head_deadline_q[c];
      end
    end
    low_first_d = '0;
    for (int i = 0; i < CtxSlots; i++) begin
      for (int j = i + 1; j < CtxSlots; j++) begin
        low_first_d[i][j] = low_first(head[i], head[j]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_first_q  <= '0;
      head_valid_q <= '0;
    end else begin
      low_first_q <= low_first_d;
      for (int c = 0; c < CtxSlots; c++) head_valid_q[c] <= head[c].valid;
    end
  end

  // A node's left winner always has the lower context, so only the upper half of the outcomes
  // is read.
  always_comb begin
    for (int c = 0; c < CtxSlots; c++) begin
      node[CtxSlots+c].valid = head_valid_q[c];
      node[CtxSlots+c].ctx   = CtxSelW'(c);
    end
    for (int n = CtxSlots - 1; n >= 1; n--) begin
      node[n].valid = node[2*n].valid || node[2*n+1].valid;
      node[n].ctx   = low_first_q[node[2*n].ctx][node[2*n+1].ctx] ? node[2*n].ctx : node[2*n+1].ctx;
    end
  end

  assign pick = node[1].valid && !pick_valid_q && !prep_valid_q && !admit_hold;
  assign pop = pick_valid_q;
  assign pop_ctx = pick_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else if (pick || pick_valid_q) begin
      pick_valid_q <= pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_ctx_q <= '0;
    end else if (pick) begin
      pick_ctx_q <= node[1].ctx;
    end
  end

  // PREPARATION
  logic                     prep_skip_q;  // aborted before the pick: no priors, no load
  logic                     prep_aborted_q;
  logic       [CtxSelW-1:0] prep_ctx_q;
  logic       [   TagW-1:0] prep_tag_q;
  logic                     ld_hold;
  logic                     prep_half_q;
  logic                     pg_sent_q;
  logic                     pg_done_q;
  logic                     ld_sent_q;
  logic                     prep_parity_q;
  logic                     freed_q;
  logic                     pop_aborted;
  logic                     start_fire;
  logic                     pg_take;
  logic                     ld_take;
  logic                     free_fire;
  logic                     free_load;
  logic                     free_skip;
  logic                     ld_busy_q;  // the loader holds a job
  logic       [CtxSelW-1:0] ld_ctx_q;
  ring_free_t               ld_free_q;

  assign pop_aborted = entry_aborted_q[pop_ctx][rd_ptr_q[pop_ctx][PtrW-1:0]] ||
      regs_sch_abort[pop_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
    end else if (pop || start_fire) begin
      prep_valid_q <= pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_ctx_q  <= '0;
      prep_tag_q  <= '0;
      prep_skip_q <= 1'b0;
    end else if (pop) begin
      prep_ctx_q  <= pop_ctx;
      prep_tag_q  <= head_tag_q[pop_ctx];
      prep_skip_q <= pop_aborted;
    end
  end

  // Alternate halves and buffers: the job two picks back has left its half when this pick happens.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_half_q <= 1'b0;
    end else if (start_fire) begin
      prep_half_q <= !prep_half_q;
    end
  end

  // The abort flag freezes once the decode start is offered, so the offered job stays stable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_aborted_q <= 1'b0;
    end else if (pop || (prep_valid_q && !sch_eng_start_valid && regs_sch_abort[prep_ctx_q])) begin
      prep_aborted_q <= pop ? pop_aborted : 1'b1;
    end
  end

  assign sch_pg_start_valid = prep_valid_q && !prep_skip_q && !pg_sent_q;
  assign sch_pg_start_job = job_rd;
  assign sch_pg_start_half = prep_half_q;
  assign pg_take = sch_pg_start_valid && sch_pg_start_ready;

  // The job in preparation waits for its carry, for the idle events. Its load
  // is offered at once, and only the loader's head reads wait.
  assign ld_hold = ing_sch_carry_wait[prep_ctx_q] && !prep_aborted_q &&
      (ing_sch_carry_seq[prep_ctx_q][TagW-1:0] == prep_tag_q);

  assign sch_eng_load_valid = prep_valid_q && !prep_skip_q && !ld_sent_q;
  assign sch_eng_load_job = job_rd;
  assign sch_eng_load_buf = prep_half_q;
  assign ld_take = sch_eng_load_valid && sch_eng_load_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_sent_q <= 1'b0;
    end else if (pop || pg_take) begin
      pg_sent_q <= pg_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_sent_q <= 1'b0;
    end else if (pop || ld_take) begin
      ld_sent_q <= ld_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_done_q <= 1'b0;
    end else if (pop || pg_sch_done) begin
      pg_done_q <= pop ? pop_aborted : 1'b1;
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_parity_q <= 1'b0;
    end else if (pop || pg_sch_done) begin
      prep_parity_q <= !pop && pg_sch_done_parity;
    end
  end

  // RING FREE
  // After the detector load, from the loader's job, or at once for a job that
  // skips it. A skipped job of the loader's context waits for the load to end,
  // so that a context's frees stay in order.
  assign free_load = eng_sch_loaded;
  assign free_skip = prep_valid_q && prep_skip_q && !freed_q && !eng_sch_loaded &&
      !(ld_busy_q && (ld_ctx_q == prep_ctx_q));
  assign free_fire = free_load || free_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= 1'b0;
    end else if (pop || free_skip) begin
      freed_q <= !pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ing_free_valid <= 1'b0;
    end else if (free_fire || sch_ing_free_valid) begin
      sch_ing_free_valid <= free_fire;
    end
  end

  ring_free_t skip_free;

  always_comb begin
    skip_free.ctx = job_rd.ctx;
    skip_free.exp_tag = job_rd.exp_tag;
    skip_free.upto = job_rd.ring_base + RingAddrW'(job_rd.commit) * RingAddrW'(job_rd.bpr);
  end

  always_ff @(posedge clk) begin
    if (free_fire) sch_ing_free <= free_load ? ld_free_q : skip_free;
  end

  // SOLUTION BUFFERS
  // Buffers are taken at decode start and given back at commit done, both in job order, so the
  // buffer number is the low bits of a ring pointer.
  logic     [     SolW:0] alloc_ptr_q;
  logic     [     SolW:0] done_ptr_q;
  logic     [     SolW:0] cmt_ptr_q;
  logic     [     SolW:0] free_ptr_q;
  logic                   sol_free;
  logic                   cmt_take;
  job_t     [SolBufs-1:0] slot_job_q;
  logic     [SolBufs-1:0] slot_parity_q;
  dec_sum_t [SolBufs-1:0] slot_sum_q;
  job_t                   start_job;

  assign sol_free = (alloc_ptr_q - free_ptr_q) != (SolW + 1)'(SolBufs);

  always_comb begin
    start_job = job_rd;
    start_job.flags.aborted = job_rd.flags.aborted || prep_aborted_q;
  end

  // The start waits for the load to be taken, and the engine holds the leg
  // start until the detectors are read.
  assign sch_eng_start_valid = prep_valid_q && pg_done_q && (prep_skip_q ? freed_q : ld_sent_q) &&
      sol_free;
  assign sch_eng_start_job = start_job;
  assign sch_eng_start_half = prep_half_q;
  assign sch_eng_start_buf = prep_half_q;
  assign sch_eng_start_sol = alloc_ptr_q[SolW-1:0];
  assign start_fire = sch_eng_start_valid && sch_eng_start_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
    end else if (start_fire) begin
      alloc_ptr_q <= alloc_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ptr_q <= '0;
    end else if (eng_sch_done_valid) begin
      done_ptr_q <= done_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_ptr_q <= '0;
    end else if (cmt_take) begin
      cmt_ptr_q <= cmt_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ptr_q <= '0;
    end else if (cmt_sch_done) begin
      free_ptr_q <= free_ptr_q + 1'b1;
    end
  end

  // LOADER'S JOB
  // The load outlives the preparation, because the decode may start before the
  // loader has read the rounds that the carry reaches. Its head waits while the
  // carry is owed. An abort of its context before the load ends cancels it, and
  // the window is then reported aborted.
  logic            ld_started_q;
  logic            ld_cancel_q;
  logic [TagW-1:0] ld_tag_q;
  logic [SolW-1:0] ld_slot_q;
  logic            ld_cancel_set;
  logic            ld_own_start;
  logic            ld_cancel_start;

  // The record stays after the load ends, until the next take, so that a
  // cancel still reaches a job whose start is taken later. The cancel reaches
  // the loader in the cycle of the abort, so that both agree on whether the
  // load ended before it. An abort in the cycle of eng_sch_loaded is too late.
  assign ld_cancel_set = ld_busy_q && !eng_sch_loaded && !ld_cancel_q && regs_sch_abort[ld_ctx_q];
  assign ld_own_start = ld_sent_q && !prep_skip_q && !ld_started_q;
  assign ld_cancel_start = ld_own_start && (ld_cancel_q || ld_cancel_set);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_busy_q    <= 1'b0;
      ld_started_q <= 1'b0;
      ld_cancel_q  <= 1'b0;
      ld_ctx_q     <= '0;
      ld_tag_q     <= '0;
      ld_slot_q    <= '0;
    end else begin
      if (ld_take) begin
        ld_busy_q    <= 1'b1;
        ld_started_q <= 1'b0;
        ld_cancel_q  <= prep_aborted_q || regs_sch_abort[prep_ctx_q];
        ld_ctx_q     <= prep_ctx_q;
        ld_tag_q     <= prep_tag_q;
      end else begin
        if (eng_sch_loaded) ld_busy_q <= 1'b0;
        if (ld_cancel_set) ld_cancel_q <= 1'b1;
        if (start_fire && ld_own_start) begin
          ld_started_q <= 1'b1;
          ld_slot_q    <= alloc_ptr_q[SolW-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ld_take) ld_free_q <= skip_free;
  end

  assign sch_eng_load_hold = ld_busy_q && !ld_cancel_q && ing_sch_carry_wait[ld_ctx_q] &&
      (ing_sch_carry_seq[ld_ctx_q][TagW-1:0] == ld_tag_q);
  assign sch_eng_load_cancel = ld_cancel_q || ld_cancel_set;

  for (genvar s = 0; s < SolBufs; s++) begin : g_slot
    logic alloc_here;
    logic done_here;
    logic cancel_here;
    assign alloc_here  = start_fire && (alloc_ptr_q[SolW-1:0] == SolW'(s));
    assign done_here   = eng_sch_done_valid && (done_ptr_q[SolW-1:0] == SolW'(s));
    assign cancel_here = ld_cancel_set && ld_started_q && (ld_slot_q == SolW'(s));

    // A cancelled load turns the window's result into an aborted one.
    always_ff @(posedge clk) begin
      if (alloc_here) begin
        slot_job_q[s] <= start_job;
        slot_job_q[s].flags.aborted <= start_job.flags.aborted || ld_cancel_start;
        slot_parity_q[s] <= prep_parity_q;
      end else if (cancel_here) begin
        slot_job_q[s].flags.aborted <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (done_here) begin
        slot_sum_q[s] <= eng_sch_done_sum;
      end
    end
  end : g_slot

  // COMMIT
  // A window stopped by a layout error does not wait for its fill, so its done
  // can come while the loader still reads its head. Hold its commit until the
  // load ends, so that an abort during the fill still marks it aborted.
  dec_sum_t cmt_sum;
  logic     cmt_load_open;

  always_comb begin
    cmt_sum = slot_sum_q[cmt_ptr_q[SolW-1:0]];
    cmt_sum.parity_error = cmt_sum.parity_error || slot_parity_q[cmt_ptr_q[SolW-1:0]];
  end

  assign cmt_load_open = ld_busy_q && ld_started_q && (ld_slot_q == cmt_ptr_q[SolW-1:0]);
  assign sch_cmt_start_valid = (cmt_ptr_q != done_ptr_q) && !cmt_load_open;
  assign sch_cmt_start_job = slot_job_q[cmt_ptr_q[SolW-1:0]];
  assign sch_cmt_start_sum = cmt_sum;
  assign sch_cmt_start_sol = cmt_ptr_q[SolW-1:0];
  assign cmt_take = sch_cmt_start_valid && sch_cmt_start_ready;

  // BANK RELEASE
  // The commit's done comes in the cycle after the last beat of the result, and the bank must
  // be free from that cycle on, so the release passes the done on unregistered.
  assign sch_regs_win_done_valid = cmt_sch_done;
  assign sch_regs_win_done_bank  = slot_job_q[free_ptr_q[SolW-1:0]].tbl_bank;

  // STRUCTURAL UPDATE
  // No pick while the update is requested or still granted. The grant comes a cycle after the
  // last window in flight has sent its result, and nothing can enter in between.
  logic drained;

  assign admit_hold = regs_sch_struct_req || sch_regs_struct_grant;
  assign drained = !pick_valid_q && !prep_valid_q && !ld_busy_q && (alloc_ptr_q == free_ptr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_regs_struct_grant <= 1'b0;
    end else if (regs_sch_struct_req || sch_regs_struct_grant) begin
      sch_regs_struct_grant <= regs_sch_struct_req && drained;
    end
  end

  // IDLE AND FIRST-PRIOR EVENTS
  logic    counting_q;
  logic    first_seen_q;
  logic    first_prior_q;
  logic    engine_idle;
  logic    job_waiting;
  logic    carry_waiting;
  events_t events_d;
  events_t events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting_q <= 1'b0;
    end else if (start_fire) begin
      counting_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q <= 1'b0;
    end else if (push) begin
      first_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_prior_q <= 1'b0;
    end else if ((push && !first_seen_q) || pg_sch_done) begin
      first_prior_q <= !pg_sch_done;
    end
  end

  assign engine_idle   = counting_q && (alloc_ptr_q == done_ptr_q) && !start_fire;
  assign job_waiting   = prep_valid_q || pick_valid_q || (queue_empty != '1);
  assign carry_waiting = prep_valid_q && !prep_skip_q && ld_hold;

  always_comb begin
    events_d = '0;
    // A window held back by a structural update waits for the host and counts in no cause. One
    // that waits for its carry counts there, whatever its priors.
    events_d.idle_prior = engine_idle && ((prep_valid_q && !pg_done_q && !carry_waiting) ||
        (!prep_valid_q && job_waiting && !admit_hold));
    // The load not yet taken, or its layout not yet done. The engine reports
    // its own wait for detectors after the start.
    events_d.idle_ingest = engine_idle && prep_valid_q && pg_done_q && !carry_waiting &&
        ((!prep_skip_q && !ld_sent_q) || sch_eng_start_valid);
    events_d.idle_carry = engine_idle && carry_waiting;
    events_d.first_prior = first_prior_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else if ((events_d != '0) || (events_q != '0)) begin
      events_q <= events_d;
    end
  end

  assign sch_regs_events = events_q;

endmodule
