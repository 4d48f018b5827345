-- Posterior pipeline: issue, scoreboard, bank forwarding, iteration tag and
-- convergence credit and cancel, cycle by cycle at the smallest colliding size.

const
  NCOL: 5;          -- column slots
  NROW: 5;          -- rows
  NGRP: 4;          -- groups per iteration
  LAT: 4;           -- issue to bank write, cycles
  MAXITER: 3;       -- iteration limit of the leg

type
  col_t: 0..NCOL-1;
  row_t: 0..NROW-1;
  grp_t: 0..NGRP-1;
  stage_t: 0..LAT-1;
  iter_t: 0..MAXITER;
  count_t: 0..NROW;
  wait_t: 0..LAT+1;
  flip_t: 0..31;

  rec_t: record
    valid: boolean;
    row: row_t;
    glast: boolean;      -- last record of its group
    parity: boolean;     -- iteration parity at issue
    sat: boolean;        -- row parity even at read
    killed: boolean;
  end;

var
  pipe: array [stage_t] of rec_t;
  sign: array [col_t] of boolean;      -- stored hard decisions
  tag: array [col_t] of boolean;       -- iteration tag per slot
  pending: array [col_t] of boolean;   -- scoreboard
  inflight: array [col_t] of 0..2;     -- reference: issued writers not yet written
  readthis: array [col_t] of boolean;  -- reference: read in the current iteration
  syn: array [row_t] of boolean;
  grp: grp_t;                          -- next group to issue
  second: boolean;                     -- second record of the current group due
  iter: iter_t;
  count: count_t;
  converged: boolean;
  stopped: boolean;                    -- issue has stopped
  waited: wait_t;

-- GRAPH
-- rows: 0 = {0,1}, 1 = {2,3}, 2 = {4}, 3 = {1}, 4 = {2,4}
-- groups: 0 = {row 0}, 1 = {row 1}, 2 = {row 2, row 3} as two records, 3 = {row 4}
function has(r: row_t; c: col_t): boolean;
begin
  switch r
  case 0: return c = 0 | c = 1;
  case 1: return c = 2 | c = 3;
  case 2: return c = 4;
  case 3: return c = 1;
  else return c = 2 | c = 4;
  endswitch;
end;

function first_row(g: grp_t): row_t;
begin
  switch g
  case 0: return 0;
  case 1: return 1;
  case 2: return 2;
  else return 4;
  endswitch;
end;

function two_records(g: grp_t): boolean;
begin
  return g = 2;
end;

function second_row(g: grp_t): row_t;
begin
  return 3;
end;

function row_parity(r: row_t): boolean;
var p: boolean;
begin
  p := syn[r];
  for c: col_t do
    if has(r, c) & sign[c] then p := !p; endif;
  endfor;
  return p;
end;

function flip_bit(f: flip_t; c: col_t): boolean;
begin
  switch c
  case 0: return f % 2 = 1;
  case 1: return (f / 2) % 2 = 1;
  case 2: return (f / 4) % 2 = 1;
  case 3: return (f / 8) % 2 = 1;
  else return (f / 16) % 2 = 1;
  endswitch;
end;

-- SCOREBOARD: the group may issue when none of its slots is pending
function group_clear(g: grp_t): boolean;
begin
  for c: col_t do
    if (has(first_row(g), c) | (two_records(g) & has(second_row(g), c))) & pending[c] then
      return false;
    endif;
  endfor;
  return true;
end;

procedure read_row(r: row_t; glast: boolean);
begin
  for c: col_t do
    if has(r, c) then
      assert inflight[c] = 0 "stale read";
      assert (tag[c] != (iter % 2 = 1)) = (!readthis[c] & iter > 0)
             "memory term applied on the wrong read";
      readthis[c] := true;
      pending[c] := true;
      inflight[c] := inflight[c] + 1;
    endif;
  endfor;
  pipe[0].valid := true;
  pipe[0].row := r;
  pipe[0].glast := glast;
  pipe[0].parity := (iter % 2 = 1);
  pipe[0].sat := !row_parity(r);
  pipe[0].killed := converged;
end;

procedure next_group();
begin
  if grp = NGRP - 1 then
    grp := 0;
    iter := iter + 1;
    for c: col_t do readthis[c] := false; endfor;
  else
    grp := grp + 1;
  endif;
end;

ruleset s0: boolean; s1: boolean; s2: boolean; s3: boolean; s4: boolean; e0: boolean; e1: boolean do
startstate "start"
begin
  for s: stage_t do undefine pipe[s]; pipe[s].valid := false; endfor;
  for c: col_t do
    sign[c] := false; tag[c] := false; pending[c] := false;
    inflight[c] := 0; readthis[c] := false;
  endfor;
  sign[0] := e0; sign[1] := e1;
  syn[0] := s0; syn[1] := s1; syn[2] := s2; syn[3] := s3; syn[4] := s4;
  grp := 0; second := false; iter := 0; count := 0;
  converged := false; stopped := false; waited := 0;
end;
endruleset;

-- One clock cycle. flips chooses the write-back's new hard decisions and
-- go whether the next group's records are ready this cycle.
ruleset flips: flip_t; go: boolean do
rule "cycle"
  !(stopped & forall s: stage_t do !pipe[s].valid end)
  & (pipe[LAT-1].valid | flips = 0)
==>
var wb: rec_t; flipped: boolean;
begin
  -- WRITE STAGE
  wb := pipe[LAT-1];
  if wb.valid then
    flipped := false;
    for c: col_t do
      if has(wb.row, c) then
        pending[c] := false;
        inflight[c] := inflight[c] - 1;
        if !wb.killed then
          tag[c] := wb.parity;
          if flip_bit(flips, c) then
            sign[c] := !sign[c];
            flipped := true;
          endif;
        endif;
      endif;
    endfor;

    -- CONVERGENCE CREDIT
    if !wb.killed & !converged then
      if wb.sat & !flipped then
        if count < NROW then count := count + 1; endif;
      else
        count := 0;
      endif;
      if wb.glast & count = NROW then
        converged := true;
        for s: stage_t do
          if s < LAT-1 & pipe[s].valid then pipe[s].killed := true; endif;
        endfor;
      endif;
    endif;
  endif;

  -- ISSUE
  if converged then stopped := true; endif;
  for s := LAT-1 to 1 by -1 do pipe[s] := pipe[s-1]; endfor;
  undefine pipe[0];
  pipe[0].valid := false;
  if second then
    read_row(second_row(grp), true);
    second := false;
    next_group();
  elsif !stopped & go then
    if grp = 0 & iter = MAXITER then
      stopped := true;
    elsif group_clear(grp) then
      waited := 0;
      read_row(first_row(grp), !two_records(grp));
      if two_records(grp) then
        second := true;
      else
        next_group();
      endif;
    else
      assert waited < LAT + 1 "a group waits longer than the pipeline";
      waited := waited + 1;
    endif;
  endif;
end;
endruleset;

invariant "a converged leg ends with H e = s"
  (converged & stopped & forall s: stage_t do !pipe[s].valid end)
  -> forall r: row_t do !row_parity(r) end;

invariant "a slot is pending exactly while a write is in flight"
  forall c: col_t do pending[c] = (inflight[c] > 0) end;

-- The leg has ended and the pipeline is empty.
rule "leg ended"
  stopped & forall s: stage_t do !pipe[s].valid end
==>
begin
end;
