-- Window lifecycle: ingest, scheduler, prior halves, detector buffers, engine,
-- solution buffers, commit, carries, truncation and abort, as messages.

const
  NCTX: 2;
  NEXP: 2;      -- experiments per context
  NWIN: 2;      -- windows per complete experiment
  NSOL: 4;      -- solution buffers
  QDEPTH: 2;    -- jobs per context queue
  CQDEPTH: 3;   -- decoded windows waiting for commit

type
  ctx_t: scalarset(NCTX);
  exp_t: 0..NEXP-1;
  win_t: 0..NWIN-1;
  cnt_t: 0..NWIN;
  sol_t: scalarset(NSOL);
  half_t: scalarset(2);
  res_t: 0..NEXP*NWIN;

  job_t: record
    ctx: ctx_t;
    exp: exp_t;
    win: win_t;
    seq: 0..NEXP*NWIN-1; -- per-context formation order
    last: boolean;      -- last window of its experiment (no carry)
    aborted: boolean;
  end;

  -- context state in the ingest
  ing_state_t: enum { Closed, Open, Truncating, Finished };

  half_state_t: enum { HFree, HFilling, HFull };
  sol_state_t: enum { SFree, SDecoding, SCommitting };

  stage_t: record
    busy: boolean;
    job: job_t;
  end;

var
  -- INGEST
  ing: array [ctx_t] of record
    state: ing_state_t;
    exp: exp_t;            -- current experiment
    started: 0..NEXP;      -- experiments started
    formed: cnt_t;         -- windows formed in the current experiment
    carried: cnt_t;        -- carries applied in the current experiment
  end;
  carry: array [ctx_t] of record  -- carry channel from commit
    valid: boolean;
    exp: exp_t;
    win: win_t;
  end;

  -- SCHEDULER
  queue: array [ctx_t] of record
    count: 0..QDEPTH;
    job: array [0..QDEPTH-1] of job_t;
  end;
  aborted_exp: array [ctx_t] of record   -- abort seen for this experiment
    valid: boolean;
    exp: exp_t;
  end;
  half: array [half_t] of record
    state: half_state_t;
    job: job_t;
  end;
  sol: array [sol_t] of record
    state: sol_state_t;
    job: job_t;
  end;
  pg: stage_t;             -- prior generation and detector load
  pg_half: half_t;
  ready: stage_t;          -- priors and detectors done, waiting for the engine
  ready_half: half_t;
  eng: stage_t;            -- decoding
  eng_sol: sol_t;
  cq: record
    count: 0..CQDEPTH;
    job: array [0..CQDEPTH-1] of job_t;
    sol: array [0..CQDEPTH-1] of sol_t;
  end;
  cmt: stage_t;
  cmt_sol: sol_t;
  cmt_carried: boolean;

  -- OBSERVER
  results: array [ctx_t] of res_t;
  seen_abort: array [ctx_t] of record
    valid: boolean;
    exp: exp_t;
  end;
  formed_total: array [ctx_t] of res_t;

function job_eq(a: job_t; b: job_t): boolean;
begin
  return a.ctx = b.ctx & a.exp = b.exp & a.win = b.win;
end;

function context_busy(c: ctx_t): boolean;
begin
  return (pg.busy & pg.job.ctx = c) | (ready.busy & ready.job.ctx = c)
       | (eng.busy & eng.job.ctx = c);
end;

procedure form_window(c: ctx_t; last: boolean);
var j: job_t;
begin
  assert queue[c].count < QDEPTH "job queue overflow";
  j.ctx := c; j.exp := ing[c].exp; j.win := ing[c].formed; j.last := last;
  j.seq := formed_total[c];
  j.aborted := false;
  queue[c].job[queue[c].count] := j;
  queue[c].count := queue[c].count + 1;
  ing[c].formed := ing[c].formed + 1;
  formed_total[c] := formed_total[c] + 1;
end;

procedure pop_queue(c: ctx_t);
begin
  for i := 0 to QDEPTH-2 do
    if i + 1 < queue[c].count then
      queue[c].job[i] := queue[c].job[i+1];
    else
      undefine queue[c].job[i];
    endif;
  endfor;
  undefine queue[c].job[QDEPTH-1];
  queue[c].count := queue[c].count - 1;
end;

procedure mark_aborted(c: ctx_t; e: exp_t);
begin
  for i: 0..QDEPTH-1 do
    if i < queue[c].count & queue[c].job[i].exp = e then queue[c].job[i].aborted := true; endif;
  endfor;
  if pg.busy & pg.job.ctx = c & pg.job.exp = e then pg.job.aborted := true; endif;
  if ready.busy & ready.job.ctx = c & ready.job.exp = e then ready.job.aborted := true; endif;
end;

startstate "reset"
begin
  for c: ctx_t do
    ing[c].state := Closed; ing[c].exp := 0; ing[c].started := 0;
    ing[c].formed := 0; ing[c].carried := 0;
    carry[c].valid := false; undefine carry[c].exp; undefine carry[c].win;
    queue[c].count := 0; undefine queue[c].job;
    aborted_exp[c].valid := false; undefine aborted_exp[c].exp;
    results[c] := 0; seen_abort[c].valid := false; undefine seen_abort[c].exp;
    formed_total[c] := 0;
  endfor;
  for h: half_t do half[h].state := HFree; undefine half[h].job; endfor;
  for s: sol_t do sol[s].state := SFree; undefine sol[s].job; endfor;
  pg.busy := false; undefine pg.job; undefine pg_half;
  ready.busy := false; undefine ready.job; undefine ready_half;
  eng.busy := false; undefine eng.job; undefine eng_sol;
  cq.count := 0; undefine cq.job; undefine cq.sol;
  cmt.busy := false; undefine cmt.job; undefine cmt_sol; cmt_carried := false;
end;

-- INGEST
ruleset c: ctx_t do

rule "first round"
  ing[c].state = Closed & ing[c].started < NEXP
==>
begin
  ing[c].exp := ing[c].started;
  ing[c].started := ing[c].started + 1;
  ing[c].state := Open;
  ing[c].formed := 0;
  ing[c].carried := 0;
end;

-- Rounds of the next window are present; a window after the first also
-- needs the carry of the window before it.
rule "form window"
  ing[c].state = Open & ing[c].formed < NWIN & ing[c].carried >= ing[c].formed
  & queue[c].count < QDEPTH
==>
begin
  form_window(c, ing[c].formed = NWIN - 1);
  if ing[c].formed = NWIN then ing[c].state := Finished; endif;
end;

-- A bad packet on an open context: the rounds since the last window start
-- become a truncated last window once the carry before it is applied.
rule "bad packet"
  ing[c].state = Open & ing[c].formed < NWIN
==>
begin
  ing[c].state := Truncating;
end;

rule "form truncated window"
  ing[c].state = Truncating & ing[c].carried >= ing[c].formed & queue[c].count < QDEPTH
==>
begin
  form_window(c, true);
  ing[c].state := Finished;
end;

rule "truncation with no rounds left"
  ing[c].state = Truncating
==>
begin
  ing[c].state := Finished;
end;

rule "experiment closed"
  ing[c].state = Finished
==>
begin
  ing[c].state := Closed;
  ing[c].formed := 0;
  ing[c].carried := 0;
end;

rule "host abort"
  (ing[c].state = Open | ing[c].state = Truncating | ing[c].state = Finished)
  & !aborted_exp[c].valid
==>
begin
  aborted_exp[c].valid := true;
  aborted_exp[c].exp := ing[c].exp;
  mark_aborted(c, ing[c].exp);
  ing[c].state := Closed;
  ing[c].formed := 0;
  ing[c].carried := 0;
end;

rule "carry arrives"
  carry[c].valid
==>
begin
  if carry[c].exp = ing[c].exp & ing[c].state != Closed then
    assert carry[c].win = ing[c].carried "carry out of order";
    ing[c].carried := ing[c].carried + 1;
  endif;
  carry[c].valid := false;
  undefine carry[c].exp; undefine carry[c].win;
end;

-- SCHEDULER: start prior generation and detector load of a queue head
ruleset h: half_t do
rule "start prior generation"
  queue[c].count > 0 & !pg.busy & !context_busy(c) & half[h].state = HFree
==>
var j: job_t;
begin
  j := queue[c].job[0];
  if aborted_exp[c].valid & aborted_exp[c].exp = j.exp then j.aborted := true; endif;
  pop_queue(c);
  pg.busy := true;
  pg.job := j;
  pg_half := h;
  half[h].state := HFilling;
  half[h].job := j;
end;
endruleset;

endruleset;

rule "prior generation done"
  pg.busy & !ready.busy
==>
begin
  assert half[pg_half].state = HFilling & job_eq(half[pg_half].job, pg.job) "half not owned";
  half[pg_half].state := HFull;
  ready := pg;
  ready_half := pg_half;
  pg.busy := false; undefine pg.job; undefine pg_half;
end;

-- ENGINE
ruleset s: sol_t do
rule "decode start"
  ready.busy & !eng.busy & sol[s].state = SFree
==>
begin
  if !ready.job.aborted & ready.job.win > 0 then
    assert ing[ready.job.ctx].exp != ready.job.exp
           | ing[ready.job.ctx].carried >= ready.job.win
           | ing[ready.job.ctx].state = Closed
           "decode before its carry";
  endif;
  -- the load sweep reads the half and frees it
  assert half[ready_half].state = HFull & job_eq(half[ready_half].job, ready.job) "half not owned";
  half[ready_half].state := HFree; undefine half[ready_half].job;
  sol[s].state := SDecoding; sol[s].job := ready.job;
  eng := ready;
  eng_sol := s;
  ready.busy := false; undefine ready.job; undefine ready_half;
end;
endruleset;

rule "decode finished and exported"
  eng.busy & cq.count < CQDEPTH
==>
begin
  assert sol[eng_sol].state = SDecoding & job_eq(sol[eng_sol].job, eng.job) "solution not owned";
  cq.job[cq.count] := eng.job;
  cq.sol[cq.count] := eng_sol;
  cq.count := cq.count + 1;
  eng.busy := false; undefine eng.job; undefine eng_sol;
end;

-- COMMIT
rule "commit start"
  cq.count > 0 & !cmt.busy
==>
begin
  cmt.busy := true;
  cmt.job := cq.job[0];
  cmt_sol := cq.sol[0];
  cmt_carried := false;
  for i := 0 to CQDEPTH-2 do
    if i + 1 < cq.count then
      cq.job[i] := cq.job[i+1]; cq.sol[i] := cq.sol[i+1];
    else
      undefine cq.job[i]; undefine cq.sol[i];
    endif;
  endfor;
  undefine cq.job[CQDEPTH-1]; undefine cq.sol[CQDEPTH-1];
  cq.count := cq.count - 1;
  sol[cmt_sol].state := SCommitting;
end;

rule "commit sends carry"
  cmt.busy & !cmt_carried & !cmt.job.last & !cmt.job.aborted & !carry[cmt.job.ctx].valid
==>
begin
  carry[cmt.job.ctx].valid := true;
  carry[cmt.job.ctx].exp := cmt.job.exp;
  carry[cmt.job.ctx].win := cmt.job.win;
  cmt_carried := true;
end;

rule "commit sends result"
  cmt.busy & (cmt_carried | cmt.job.last | cmt.job.aborted)
==>
var c: ctx_t;
begin
  c := cmt.job.ctx;
  assert sol[cmt_sol].state = SCommitting & job_eq(sol[cmt_sol].job, cmt.job) "solution not owned";
  -- per-context order and one result per window
  assert cmt.job.seq = results[c] "result out of order";
  if seen_abort[c].valid & seen_abort[c].exp = cmt.job.exp then
    assert cmt.job.aborted "decoded result after an aborted one";
  endif;
  if cmt.job.aborted then seen_abort[c].valid := true; seen_abort[c].exp := cmt.job.exp; endif;
  results[c] := results[c] + 1;
  sol[cmt_sol].state := SFree; undefine sol[cmt_sol].job;
  cmt.busy := false; undefine cmt.job; undefine cmt_sol; cmt_carried := false;
end;

-- Every context has closed its experiments and every window has its result.
rule "all done"
  forall c: ctx_t do ing[c].state = Closed & ing[c].started = NEXP & queue[c].count = 0
                     & results[c] = formed_total[c] & !carry[c].valid end
  & !pg.busy & !ready.busy & !eng.busy & !cmt.busy & cq.count = 0
==>
begin
end;

invariant "every formed window is in exactly one place or has its result"
  forall c: ctx_t do
    results[c] + queue[c].count
    + (pg.busy & pg.job.ctx = c ? 1 : 0) + (ready.busy & ready.job.ctx = c ? 1 : 0)
    + (eng.busy & eng.job.ctx = c ? 1 : 0) + (cmt.busy & cmt.job.ctx = c ? 1 : 0)
    + (cq.count > 0 & cq.job[0].ctx = c ? 1 : 0) + (cq.count > 1 & cq.job[1].ctx = c ? 1 : 0)
    + (cq.count > 2 & cq.job[2].ctx = c ? 1 : 0)
    = formed_total[c]
  end;

invariant "each solution buffer has one owner"
  forall s: sol_t do forall t: sol_t do
    (s != t & sol[s].state != SFree & sol[t].state != SFree) -> !job_eq(sol[s].job, sol[t].job)
  end end;
