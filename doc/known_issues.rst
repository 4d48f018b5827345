Known issues
============

Each line is a failing test, a missed target, a weakness found by review or a
feature not yet built, with its reason.

Features not yet built
----------------------

None of the planned features is missing. The model still runs a descriptor
when it is pushed (see the weaknesses).

Failing tests
-------------

None. Every line of ``dv/tests/top_tests.txt`` and every unit test passes in
``make test``.

Missed targets
--------------

- Clock: the block is not shown to close at 2,222 ps. The last full-size
  ``make synth`` (commit 77088d4, with the arrays mapped by access) failed by
  -307.5 ps at 1,797 endpoints, 1,387 of them between the posterior bank
  flops (down to -118.0 ps), the rest in the ingest's job sums, the sweep's
  weight sums, the scheduler's deadline compare and the window index into
  the carry valid bits. Its layout estimate met the clock with +10 ps. The
  bank forward, the job sums, the pick and the weight sums were restructured
  after that run: ``make synth-post_mem`` +310.3 ps (commit ae2b7ff),
  ``make synth-sched`` +7.9 ps and ``make synth-ingest`` +76.2 ps (commit
  16fd38d), and the sweep paths of ``make synth-vnu`` +268.4 ps (commit
  fb3fd79). ``make synth`` and ``make synth-test`` have not been run on the
  merged sources, because a full-size run takes about 35 minutes and 7.2 GB
  and the machine's memory was shared. Alone, ``make synth-graph_store``
  fails by -158.3 ps (the issue hold port into the scoreboard lookup) and
  ``make synth-vnu`` by -95.2 ps at 250 endpoints (the table bus port into
  the leg table). Inside the block both ports are driven by registers.
  ``doc/synthesis.rst`` has the figures.
- Scheduler alone: ``make synth-sched`` fails by -66.2 ps at 176 endpoints
  (commit f512966), on the port path from ``ing_sch_job`` through
  ``ing_sch_job_ready`` into the queue entries and the new head registers,
  whose enable took the push. The pick compare passes with +277.2 ps. The
  test-build run before the head registers failed by -156.4 ps at 129
  endpoints (5 in the scheduler's pick, 123 in the ingest ring's
  ``cbuf_valid_q``). With them (commit bff04e7) no scheduler endpoint fails,
  and the test build fails by -194.0 ps at 2,809 endpoints, 2,752 of them in
  the prior generator's schedule stage (``doc/synthesis.rst``).
- Layout: ``make pnr`` passes for 10 of the 17 units laid out (commit
  eea3eb1 sources). ``sol_store`` (1,042 and 1,478 router DRC faults) and
  ``ingest`` (2,449 and 2,360) miss after two runs, with the faults at the
  pin edges of the 128 x 64 register files on M4. ``commit`` was stopped in
  detailed routing with -176.4 ps of WC setup slack at 1,318 endpoints after
  clock tree repair. ``post_mem`` (142,285 cells at 24 words), ``vnu``
  (168,126 cells at 8 words), ``graph_store`` (252,590 cells at test sizes)
  and ``prior_gen`` (605,011 cells at reduced sizes) were not laid out, for
  machine time, and the engine is laid out as its control unit
  (``bp_engine_ctl``), not whole.
- Equivalence: ``make eqcheck`` proved the ten routed netlists and four
  synthesized unit netlists that exist. The full-size netlists of
  ``post_mem``, ``vnu`` and ``graph_store`` and the units without a layout
  were not proved.
- Gate level: ``make gatesim`` (the whole test-build netlist) has not run,
  because ``make synth-test`` (1,552,811 cells) ran out of memory while the
  machine was shared. ``make gatesim-units`` passed ``top_smoke`` and
  ``top_reset`` with eight unit netlists in the RTL test build, with every
  control output known from the first cycle out of reset.
- Engine idle with one context: ``make perf-one`` (``cols2048_one``) counts
  ``IDLE_PRIOR`` 0 and ``IDLE_INGEST`` 0, against a target of zero, but
  ``IDLE_CARRY`` rose from 463 to 598 (commit 81a2dd9), where it should
  fall. The wait for the carry itself did not change, and the reading of the
  first three rounds after the carry now counts there too. On
  ``full_size_tiles`` (``make perf-full``, commit 725d01a) ``IDLE_PRIOR`` and
  ``IDLE_INGEST`` are 0 and ``IDLE_CARRY`` is 1,856 over 10 windows, against
  536 and 1,640 on the same compiler output before the change (commit
  ea34662), so the carry wait rose there too.

Weaknesses
----------

- The platform's macro models give every macro the same 218 ps clock to
  output and 50 ps setup, at a typical corner only, so the macro paths of
  ``make synth`` are not slow-corner figures.
- ``top_dma_partial`` sees a word kept against the rule only where a window's
  result depends on it. With ``+partial_clean``, giving the block the words
  of the error beat (``+partial_probe``) fails the test for the schedule and
  heating loads, but not for the mechanism list load, whose error beat holds
  two entries that no result depends on.
- The model runs a descriptor when it is pushed, so the tests never let a
  ``TBL_DATA`` write meet a running load, a swap meet the forming of a window,
  or ``CTRL.struct_update`` fall during a structural load. Those races are
  left to the unit tests.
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
- ``top_deadline_order`` checks every window of one-round experiments from
  four contexts against the earliest-deadline rule, but exact ties between
  contexts cannot be placed, because the cycle in which a window is formed is
  known only between two ``SEQ`` reads.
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
- A context enabled while a DMA load into its selected bank runs holds prior
  generation of every context until the load ends, because the schedule
  table's single-port RAMs cannot be read in a cycle of the load's writes
  and the DMA writes on every beat.
- ``DECODE_CYCLES`` is held while a started window waits for its detectors,
  but no test compares the counter with an expected value.
- No top-level test lands an abort on a started window whose first three
  rounds still wait for their carry. The cancel is checked in the
  scheduler's and the engine's unit tests.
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
- Mutant m81 (the parity flag of ``lbv_bp_engine_ctl``) survives
  ``tb_engine``, which raises no parity event of the VNU during a leg, so the
  engine's rows stay out of the mutant runs.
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
