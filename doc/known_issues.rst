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

- Layout of the prior generator's schedule path, after two attempts:
  ``make pnr-prior_gen_sched`` (334,983 cells at reduced sizes) routes every
  net with no router fault and meets hold at both corners and setup at BC,
  but misses setup at WC by -158.5 ps (commit cda908e), its best figure,
  against -296.8 ps in the first attempt (commit c68f9f5). The failing paths
  run from the input ``rd_slot`` through the slot scratch select to the
  outputs ``rd_transport_mag`` and ``rd_idle_mag``. Inside the prior
  generator they run from the mechanism RAM's read data through the kind
  select into the stage 2 registers. The first attempt took ``rd_slot`` at the
  RAM's clock to output and the second also gave the outputs the budget of
  their receivers (see the synthesis note, Constraints), which left a path
  of about 1,870 ps between two ports that the floorplan puts on different
  edges of the die. Registering the slot values
  inside the schedule path would end the miss, but adds a stage to the prior
  generator's pipeline, which is an architecture change that was not made.
  Its route needed 17.1 GB of memory. The routed netlist of the second
  attempt is proved equal to its RTL. The prior generator's mechanism table,
  decode and prior buffer are in no layout.
- Layout of the other units: ``make pnr`` passes for the other 19 units.
  ``ingest`` passed on commit 0e477c0 (the release sources), ``sched``,
  ``conv``, ``regs``, ``bp_engine_ctl`` and the graph store's loader and
  issue on commit 38ef5ce, ``commit`` and ``vnu`` on commit ed04f8e, the
  graph store's pool and the prior generator's lane on commit b6f8f2f,
  ``sol_store`` on commit 840513b, ``post_mem`` on commit 2f9eb81, and
  ``reset_sync``, ``dma``, ``cnp``, ``benes``, ``relay`` and ``hazard_sb``
  on commit eea3eb1. Every unit's RTL is that of the release but for the
  last six, whose RAM wrappers since gained a guard that keeps the row
  select inside the array (commits 7be7d8c and db698cc). The layouts before
  commit ed04f8e took their input minimums from the ideal clock edge, which
  pads more for hold than the virtual clock at the unit's tree does, and
  were not run again with it. The engine is laid out as its control unit
  (``bp_engine_ctl``), not whole.
- Equivalence: ``make eqcheck`` proves the routed netlists of the 20 laid-out
  units (the synthesis note gives the commit of each proof) and the
  synthesized netlists of ``make synth-post_mem``, ``make synth-vnu``,
  ``make synth-ingest``, ``make synth-sched`` and the units of commit
  eea3eb1. The full-size netlist of ``make synth-graph_store`` (synthesized
  on commit c68f9f5, whose graph store is that of the release) is not
  proved: its proof was stopped undecided twice, after 12 and 16 minutes of
  its hour, for machine time.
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
  read of every load comes a cycle later. ``make perf-one`` on commit c68f9f5,
  after that change, still counts ``IDLE_PRIOR`` 0, ``IDLE_INGEST`` 0 and
  ``IDLE_CARRY`` 555.

Weaknesses
----------

- Clock margin: the test build meets the clock with a small margin. ``make
  synth-test`` on the release sources (commit 0e477c0) has +43.8 ps in the
  netlist timing and +4 ps in the layout estimate, with its worst path in
  the graph store's issue sequencer. On commit 51cc45e it failed by -29.9 ps
  at one endpoint in the ingest ring, which commit 0e477c0 fixed, and at
  commit 7a9407c it had +13.5 ps. Before that it failed by -104.7 ps at 10
  endpoints (commit b6f8f2f) and by -194.0 ps at 2,809 endpoints (commit
  bff04e7), 2,752 of them in the prior generator's schedule stage, which had
  no failing endpoint in the runs before and after. Runs thus move paths by
  more than the margin, and a later run can fail. The full-size block meets
  the clock with +131.0 ps, and +26 ps in the layout estimate (``make
  synth``, commit 0e477c0). Alone, ``make synth-vnu``,
  ``make synth-graph_store`` (commit c68f9f5) and ``make synth-ingest``
  (commit 0e477c0) meet the clock, the graph store with 6 ps and the ingest
  with 2 ps to spare in the layout estimate. ``doc/synthesis.rst`` has the
  figures.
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
- The gate-level run (``make gatesim``) has no delays. It passed on the
  netlist of the test build at commit 0e477c0 (the release sources), which
  meets the clock. Its testbench leaves out the
  relay leg gap and the parity flips, which reach inside the RTL, so no
  parity test and no relay gap measurement runs on a netlist.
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
