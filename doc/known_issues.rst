Known issues
============

Each line is a failing test, a missed target, a weakness found by review or a
feature not yet built, with its reason.

Features not yet built
----------------------

None of the planned features is missing.

Failing tests
-------------

None.

Missed targets
--------------

- Layout of the prior generator's schedule path, after three attempts:
  ``make pnr-prior_gen_sched`` (334,469 cells at reduced sizes) routes every
  net with no router fault and meets hold at both corners and setup at BC,
  but misses setup at WC by -69.1 ps (commit c830c22), its best figure,
  against -296.8 ps (commit c68f9f5) and -158.5 ps (commit cda908e) before
  the slot values were registered inside the unit (commit 8b52e1c). The
  failing paths now run from the input ``rd_slot`` through the slot scratch
  select into the new slot value registers. About 1,650 ps of that path are
  wire buffers and the select, and about 260 ps are hold buffers that the
  hold repair put at its end, because ``rd_slot`` takes the usual input
  minimum of 40 ps although it comes straight from the mechanism RAM, whose
  read data cannot change before the macro's clock to output (218 ps in the
  platform's model). A minimum input delay for ``rd_slot`` from that clock to
  output is the next step and was not run. The route needed 18.2 GB of
  memory. The routed netlist of commit cda908e is proved equal to its RTL,
  and the proof of the new one is given in the synthesis note.
- Clock of the test build: ``make synth-test`` at commit c830c22 (the
  release RTL) fails its netlist timing by -293.5 ps at 7 endpoints, on the
  path from the head of the ingest's event queue through the ring's commit
  select to its used count (``u_ingest.u_ring.used_q``, 29 cells), while its
  layout estimate meets the clock with 8 ps. The ingest did not change since
  commit 0e477c0, whose test build met the clock with +43.8 ps after the
  three sums of that count were formed beside the select, so this is another
  draw of the cells on a path at the edge. The full-size block meets with
  +10.7 ps on the same path. A further register on that path was not made.
- Every gate in a layout: the prior generator's own logic (round lookahead,
  address walk, fill control, mechanism table and decode, merge control and
  prior buffer) stays in ``lbv_prior_gen`` and is in no layout, because the
  prior generator is laid out only through its schedule path and its lane.
  The engine is laid out through its units, its delay line and its reports
  included (``bp_engine_pipe`` and ``bp_engine_report``), and holds only
  their instances.
- Layout of the other units: every other unit passes ``make pnr``. The
  synthesis note gives the commit of each run. ``reset_sync``, ``dma``,
  ``benes``, ``relay`` and ``hazard_sb`` were laid out again on the release
  sources (commit ee019fa) and ``cnp`` on commit d747195, with its register
  files placed by our macro script after the macro placer's halo left 241
  spacing faults beside their supply straps. ``ingest`` passed on commit
  0e477c0, ``sched``, ``conv``, ``bp_engine_ctl`` and the graph store's
  loader and issue on commit 38ef5ce, ``commit`` and ``vnu`` on commit
  ed04f8e, the graph store's pool and the prior generator's lane on commit
  b6f8f2f, ``sol_store`` on commit 840513b and ``post_mem`` on commit
  2f9eb81, and the RTL of each is that of the release. The layouts before
  commit ed04f8e took their input minimums from the ideal clock edge, which
  pads more for hold than the virtual clock at the unit's tree does, and
  were not run again with it.
- Equivalence: ``make eqcheck`` proves the routed netlists of the laid-out
  units (the synthesis note gives the commit of each proof) and the
  synthesized netlists of ``make synth-post_mem``, ``make synth-vnu``,
  ``make synth-ingest``, ``make synth-sched`` and the units of commit
  eea3eb1. The full-size netlist of ``make synth-graph_store`` is not proved.
  Alone on the machine, with 8 threads, its proof on commit ee019fa ended
  undecided at its budget of 2,100 s (8.2 GB), with 6 compare points open,
  bits 1 to 6 of the issue's edge count register (``u_issue.p_edges_q``), a
  population count of some 20,000 gates. Before that it was stopped twice,
  after 12 and 16 minutes, for machine time. ``make synth-<unit>`` now keeps
  the stages of its synthesis and the proof takes them as hints, as the
  routed netlists' proofs do, but that run was not made.
- Relay legs at full size: ``make perf-relay`` was last run at commit
  ea34662 and not on the release sources.
- Engine idle with one context, after two attempts: ``make perf-one``
  (``cols2048_one``) counts ``IDLE_PRIOR`` 0 and ``IDLE_INGEST`` 0, against a
  target of zero, and ``IDLE_CARRY`` 549 at commit ae98cfb, its best figure
  (555 on the merged sources at commit 5ae938b),
  where it should fall below the 463 counted before the decode start ran
  ahead of the detector load. It read 598 at commit 81a2dd9 and 589 with the
  commit unit's registered outputs (commit ba2e8e8). A traced switch without
  carry bits waits 31 cycles: 1 to the commit start, 17 in the column walk,
  2 to the carry's beat, 3 in the ingest and 8 to read the head. The commit
  is started by the decode done at the end of the export sweep, 10 cycles
  after the last word it reads is written. The second attempt sends the
  carry's done on its last beat, lets the ingest take a beat every cycle,
  forms the first beat as the walk ends and saves a cycle per committed round
  in the walk. The ingest's second carry input register was taken out again
  (commit 743d55b), because mutant m11 then survived ``tb_ingest``. Without
  it ``IDLE_CARRY`` reads 555 (commit 5ae938b). Starting the commit with the
  export sweep, for about 300 cycles more, is proposed in the architecture
  note (Commit start with the export sweep) and not built. On ``full_size_tiles`` (``make perf-full``,
  commit 725d01a) ``IDLE_PRIOR`` and ``IDLE_INGEST`` are 0 and
  ``IDLE_CARRY`` is 1,856 over 10 windows, against 536 and 1,640 on the same
  compiler output before the decode start change (commit ea34662).
  ``make perf-full`` has not been run since. The graph store's loader now
  sizes a load a cycle after its accept (commit 02050e4), so the first ring
  read of every load comes a cycle later. ``make perf-one`` on commit 490d734,
  after that change and the added prior generator stage, still counts
  ``IDLE_PRIOR`` 0, ``IDLE_INGEST`` 0 and ``IDLE_CARRY`` 555.

Weaknesses
----------

- Clock margin: the ingest ring's used count is the block's latest path.
  ``make synth`` at commit c830c22 meets the clock with +10.7 ps on it (from
  ``u_ingest.u_parse.evt_head_q`` to ``u_ingest.u_ring.used_q``), and +21 ps
  in the layout estimate, where commit 0e477c0 had +131.0 ps. ``make
  synth-graph_store`` (commit ee019fa) keeps 6 ps in its layout estimate and
  ``make synth-ingest`` (commit 0e477c0) 2 ps. Runs move paths by tens to
  hundreds of picoseconds without a change of their logic, so a later run
  can fail (see the test build under Missed targets). The synthesis note has
  the figures.
- The fix of design-review row C3 (the commit of a window stopped by a graph
  error waits while the loader still holds its job) is checked by
  ``tb_sched`` and the scheduler's checker. ``top_abort_fill`` places aborts
  around that fill and passes, but the ports cannot show that an abort landed
  inside the fill: on the block of commit b6f8f2f, window 1 came back
  ``graph_error`` for every abort 2 to 32 cycles after the first beat of
  window 0's result, and aborted where ``RECORDS`` still grew after the
  abort (three placements of 14, seeds 119 and 120). Window 1's wait for its
  carry had always ended by the first read after the abort, and the
  specification bounds neither the fill nor the detector reads after the
  carry.
- The gate-level run (``make gatesim``) has no delays, and its netlist (the
  test build of commit c830c22) misses the clock in its netlist timing, so it
  checks the logic that synthesis built and not its timing. Its testbench
  leaves out the relay leg gap and the parity flips, which reach inside the
  RTL, so no parity test and no relay gap measurement runs on a netlist.
- The platform's macro models give every macro the same 218 ps clock to
  output and 50 ps setup, at a typical corner only, so the macro paths of
  ``make synth`` are not slow-corner figures.
- A unit laid out alone checks hold at its inputs against a virtual clock
  with one latency for both corners (the earliest arrival at either), so at
  WC its inputs are padded for more skew than its own tree has. Its outputs
  keep a minimum of 10 ps from the clock edge, which any register-driven
  output meets, so hold between two units rests on the reading unit's input
  check. Neither stands in for a layout of the whole block, whose clock tree
  differs from every unit's.
- ``top_dma_partial`` sees a word kept against the rule only where a window's
  result depends on it. With ``+partial_clean``, giving the block the words
  of the error beat (``+partial_probe``) fails the test for the schedule and
  heating loads, but not for the mechanism list load, whose error beat holds
  two entries that no result depends on.
- The model runs a descriptor once the ports show that the block has run it:
  the first burst of a load, a completion counted in ``GSTATUS`` or the queue
  seen settled. Until then a ``TBL_DATA`` write, or a push into a queue that
  may be full, has no single outcome and the model reports it as a violation,
  so the tests drain the queue or hold a load before such an access.
  ``top_window_race`` and ``top_struct_fall`` reach their races only with a
  load held by the memory, never in the cycles between a load's last beat and
  its completion.
- The model checks only the oldest waiting load for a change of its refusal
  (a bank coming into use, the grant) while it may have started unseen. A
  load behind it is judged as things stand when the ports show it ran.
- A window that a swap of its context may have met is decoded on both
  banks, and ``top_swap_race`` accepts either result, with a context's
  windows moving to the new bank in order. The block assigns a window's
  sequence number some cycles after the ``tlast`` of its last round (about
  110 cycles for one window of ``top_swap_race_sched`` in a run that read
  ``SEQ`` after the push, on the block of commit b6f8f2f, while its context
  held many one-round windows),
  and the specification bounds neither that delay nor the cycle of the
  swap. A swap that may run therefore meets every held
  window of its contexts that no ``SEQ`` read has shown formed, and only
  the windows shown formed before the push are held to the old bank. The
  rule that a window formed in the swap's own cycle keeps the old bank is
  not checked exactly. A window met may not carry into another window, and
  no parity fault may be stored, or the model reports a violation.
- The ``row_shapes`` case never converges, in the fixed-point model and in
  double-precision BP alike, because most of its columns have degree one, so
  its checks of convergence are weak.
- No top-level test compares ``IDLE_CARRY`` with an expected value. The
  count is checked in the scheduler's unit test, ``make perf`` reads 0 and
  ``make perf-one`` reads it without a target.
- The ingest's unit test checks ``ing_sch_carry_wait`` one way only: a
  context may report a wait only while a carry is owed to it, or up to 40
  cycles after the carry's last beat, because the carry queues behind round
  commits. Its mock scheduler sends a window's whole carry before it loads
  the next window, so a missing report shows only as detectors read while the
  carry's last beat still waits in the ingest.
- Windows stopped by a graph error end in their first iteration, so the check
  of their partial hard decisions is weak.
- Parity at the top level: where the specification does not fix the order of
  first errors (the prior generator's slots, the prior generator against the
  engine, and windows in flight together), the capture in ``TBL_ERR`` is
  checked only to be one of the model's candidates. Every parity test so far
  has a single candidate, so a capture between candidates is not exercised.
  ``top_parity_pwl_heat`` stores bad words in a PWL entry and a heating
  entry that the same slots use, and checks that both tables count in every
  window that reads them. Whether the two reports meet in one cycle cannot be
  seen at the ports, so that rule is checked only in the registers' unit
  test.
- The model applies the rule that a unit reads only what its result depends
  on to whole entries: a group that issues reads every word of its records,
  and every slot of a decoded window reads its whole mechanism entry, so a
  word whose bits cannot change a result (Benes switches that route only
  invalid banks, for example) still counts as read. It also takes a window
  flagged before decode as reading no word, prior tables included, and leg 0
  of a window stopped by a graph error as reading its gamma words. The
  specification does not say these in so many words, and no parity test
  reaches the last two.
- The deadline tests (``top_deadline``, ``top_deadline_order`` and
  ``top_deadline_tie``) take each window's deadline from the cycle in which
  the ``tlast`` beat of its last round was taken, and check the order of the
  results against the earliest-deadline rule exactly, ties to the lower
  context. ``top_deadline_tie`` builds equal deadlines in two to four
  contexts and deadlines one cycle apart both ways. Every window of a batch
  is formed before admission resumes and soon after its ``tlast``, so no
  top-level test reaches a window formed long after its ``tlast`` behind a
  full queue, or an abort that reaches a window before its sequence number
  is assigned. The ingest's unit test checks every job's deadline exactly,
  behind a held queue and across an abort. The ports do not show when a
  carry is applied, so a window that waits for one is checked only not to
  pass an earlier window of another context, and its place after the others
  is not checked.
- The scheduler orders two deadlines correctly only while they differ by
  less than 2^31 cycles (about 4.7 s). A window that waits that long after
  the ``tlast`` of its last round, such as a truncated last window formed by
  a late bad packet or windows held while a structural update holds
  admission, compares as due later than the fresh windows of other contexts.
  It still leaves once they drain. Simulation does not reach that age.
- The relay tests that land a reset or an abort inside a leg wait for
  ``RECORDS`` to grow by 36 (about three iterations of their cases, a figure
  of the model) and then up to 200 cycles. ``LEGS`` and ``ITERATIONS`` grow
  only at a window's result, so they cannot place the event.
- The relay windows decoded at full size (``make perf-relay``) converge in
  leg 1 (``relay_full``, 128 words) or in no leg (``long_window_full``, 160
  words, every window runs five legs), so the leg gap of 179 cycles at 160
  words is measured on windows that commit unconverged. ``long_rounds``
  (680-column rounds at the test build) converges in no window either.
- The graph compiler fills every group of a full-degree template at M = 512
  (five templates in 640 records) only when it finds the rows to be
  translates on a lift that it can tile onto the banks, as for the team's
  bivariate-bicycle code. With its general placement the same graph takes
  1,072 records, so a full-degree code without that structure does not fit
  the pool of 768. Two placements were tried; the general one gives rows
  about 32 distinct banks, and too few rows share no column for greedy
  grouping.
- A window's bank is free from the cycle after the last beat of its result.
  ``top_bank_release`` takes a ``TBL_DATA`` write into such a bank one edge
  before that beat, at the same edge and one or two edges after it, and the
  write must be refused up to the beat's edge and stored after it, which
  the block does on seeds 125 to 128. A
  descriptor load cannot be placed in that cycle. The ports show neither the
  cycle in which a load starts nor a bound on it after the completion or the
  ``DESC_DONE`` read that lets it start, and the model reports a load whose
  refusal may change while it may run unseen as a violation. The test
  therefore lets a waiting load start either before the beat, settled while
  the beat is still held (refused), or through a ``DESC_DONE`` read one edge
  after the beat, so that it starts in the cycle after the beat at the
  earliest (taken). Both pass. Whether the second load starts in exactly that
  cycle is not known.
- A context enabled while a DMA load into its selected bank runs holds prior
  generation of every context until the load ends, because the schedule
  table's single-port RAMs cannot be read in a cycle of the load's writes
  and the DMA writes on every beat.
- ``top_abort_carry`` writes ``CMD.abort`` while results are held and a
  window waits for the carry of the window before it, which ``IDLE_CARRY``
  shows by growing on every cycle of a 300-cycle read interval, and the
  waiting window must come back aborted. The ports do not show whether that
  window was already offered to the engine or still queued, and the
  specification aborts it either way, so the cancel of a started window
  alone is checked only in the scheduler's and the engine's unit tests. The
  abort is written a few cycles after the read that showed the wait. The
  specification does not say that held results hold back a carry, so the
  test takes the wait to last over those cycles, as it did over the whole
  interval before them.
- Formal: the job-queue proof proves progress unbounded (k-induction at
  depth 12) at two contexts of two jobs, against an engine model that may end
  a decode while its detector load is still held. The block's engine holds
  the decode until the detectors are read, so progress while the engine
  waits for a held load is checked only by simulation.
- Mutant m68 (the reset value of ``last_s1`` in the VNU sweep) is proved
  equivalent by eqy inside ``make mutants``, with six reset-cleared stage
  flops left unmatched and each partition proved by k-induction at depth 3.
  The proof relies on eqy's rule that a cycle in which the reference output
  is still unknown from power-up is not compared.
- The solution buffers stay in 20 register files of 128 x 64, and the
  mechanism lists fill their 2,048 x 39 RAMs to 54%, because packing them
  further needs a read-modify-write for loads that start or end inside a
  word.
- The full-size build simulates at about 300 cycles per second, so ``make
  perf-full`` and ``make perf-relay`` take about 20 and 25 minutes with
  ``-j2`` and stay outside CI.
- The specification does not say whether a bad heating word of a slot that
  only idle mechanisms use flags the windows that read it, or whether a bad
  word in an ion slot that no mechanism uses raises
  ``IRQ_STATUS.parity_error``. The model flags a window only where a
  mechanism's LLR depends on the word and raises the interrupt for every
  word read, and the block agrees in the tests that reach these words.
