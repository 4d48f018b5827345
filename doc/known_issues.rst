Known issues
============

These are the gaps of the block that we know of, each with its reason.

Features not yet built
----------------------

Every feature of release 1.0 and the ordered-statistics post-processor are
built. The later work planned for the block (soft readout confidence,
ion-loss erasures, correlated X and Z decoding and online estimation of idle
dephasing) is not.

Failing tests
-------------

A test that fails carries the ``known-fail`` prefix in the test list, so
that ``make top`` runs and reports it without failing.

- ``top_ring_mix`` (seed 151) stops on its stimulus guard: none of its
  42,575 cycles with a round held back shows room in every ring, so its
  400-cycle check of the round port never applies. No result differs from
  the model. The guard was reached in 1 to 3 cycles before the sequencer's
  leg setup took two cycles more per leg, which moves the decode's timing
  against the stream, and the ring writer's change is not the cause (the
  same counts come before and after it). Seeds 152 to 154 reach the guard in
  one cycle each and run as ``top_ring_mix_152`` to ``top_ring_mix_154``.

Missed targets
--------------

- Carry wait with one context, after two attempts: ``make perf-one``
  (``cols2048_one``) counts ``IDLE_PRIOR`` 0 and ``IDLE_INGEST`` 0, as
  targeted, and ``IDLE_CARRY`` 568 at commit effeead. A
  switch without carry bits waited some 31 cycles in a trace of commit
  ba2e8e8, before the carry lookup was registered: 1 to the commit start, 17
  in the column walk, 2 to the carry's beat, 3 in the ingest and 8 to read
  the head. The commit is started by the decode done at the end of the export
  sweep, 10 cycles after the last word it reads is written, and the carry
  lookup is registered, so a carry's first beat of a round waits one cycle
  more. Starting the commit with the export sweep, for about 300 cycles
  more, is proposed in the architecture note (Commit start with the export
  sweep) and not built. At full size, on ``full_size_tiles`` (``make
  perf-full``, commit 10c45f7, before the carry lookup was registered),
  ``IDLE_PRIOR`` and ``IDLE_INGEST`` were 0 and ``IDLE_CARRY`` 1,772 over 10
  windows.
- Post-processor cycles per window at full size: the targets of about 3,000
  cycles without growth and 6,000 with it cannot be measured there, because
  every full-size window with a row left unsatisfied passes the column limit
  (see Post-processor below).

Weaknesses
----------

- The layout estimates of ``make synth`` and ``make synth-test`` meet the
  clock by 21 ps and 8 ps (commit f548f6d), on the sequencer's state into the
  scoreboard and on the schedule path's bank register into its stage 3
  checks. They move by several picoseconds from run to run with no change to
  these paths, so a change elsewhere may move them past the clock. The unit
  layouts that hold those paths meet with more.
- Netlist slack moves by 100 ps and more between synthesis runs whose
  changes lie elsewhere. In the test build the parser's packet mask from
  ``s_axis_syn_tdata`` keeps +12.3 ps and the post-processor's row write
  +24.8 ps (commit f548f6d), where the same logic kept +179.2 ps and
  +148.1 ps at commit 86a130c, and ``near.rpt`` lists 521 endpoints of the
  test build within 250 ps of the clock (synthesis note, Results). A later
  run can push one of these past the clock. Every watched path keeps more
  than 230 ps.
- The issue-order tests (``top_issue_phases`` and ``top_issue_single_round``
  with their variants) compare results with the model, and layered min-sum
  reaches nearly the same decisions in any group order. Copies of the model
  that reversed the phase order or dropped the interleave of rounds within
  a phase changed no result or at most 3 of them, so the order itself rests
  on the graph store's checker and ``tb_graph_store``. A window with no
  records in any round is not tested at the top level, and P of 0 or 1
  cannot be set through the registers, so it is tested only in the unit.
- The drivers of port pairs meet WC setup in layout by little at the outputs that drive the
  pairs' loads: the engine control by +31.7 ps, the post-processor's row
  former by +34.5 ps and the register block by +57.1 ps (``make
  pnr-bp_engine_ctl``, ``make pnr-osd_rows`` and ``make pnr-regs``, commit
  b524292).
- ``make synth-<unit>`` and ``make eqcheck-synth-<unit>`` were run on the
  sources of this release for the DMA, the scheduler, the ingest, the VNU and
  the graph store only, ``make gatesim-units`` was not run on them, and the
  post-processor's solver and row former have never had their synthesized
  netlists proved. Every routed unit netlist is proved at the commit of its
  layout, and every gate of the block is in one of them.
- The router warns in every unit layout that the outputs' minimum delays,
  which count from the clock edge, and their maximums, which count from a
  register's clock pin, may flatter slacks. Each is timed as given, and the
  warning has not been traced further. The hold of a path between units is
  checked at the reader's input.
- The port pairs give the wire between two units and the skew between their
  trees a share of the cycle, but the block is not assembled, so the wire
  lengths are estimates from the sizes of the unit layouts (Synthesis,
  section Port pairs). The shares of the table bus, the template directory
  and the schedule path's slot reads assume a repeater every 0.2 mm, which
  only the assembly of the block can place, and the pairs' minimums leave
  nothing for the skew between the two trees.
- The block's own inputs take their minimum on the clock edge in a unit
  layout, so the hold repair must delay each of them by about the unit's
  insertion delay, some 330 ps at WC in ``lbv_commit``, and it pads unevenly
  from run to run. ``m_axis_res_tready`` drives only the read side of
  the commit unit's result queue, and the unit keeps +190.5 ps of WC setup
  and +13.1 ps of BC hold (``make pnr-commit``, commit b524292). The block's
  clock distribution above the units is not laid out, and it would add to
  the hold that these inputs need.
- An abort that meets a job offered to the scheduler and not yet taken flags
  the job aborted before the take, as the microarchitecture note asks, and
  the ingest checker requires exactly that (``a_job_aborted_by_abort``).
  No test reaches its cover point ``c_job_aborted_offered``, neither
  ``tb_ingest`` nor a top-level run (``.ci/run`` at commit 4cd76c4), so the
  point is excluded from coverage (``dv/coverage/exclusions.txt``) and the
  assertion is checked only on the runs that happen to reach the case.
  ``make unit`` passes ``SEED`` as ``+verilator+seed``, and ``tb_ingest``
  reads only ``+seed=``, so every ``SEED`` gives it the same run.
- The fix of design-review row C3 (the commit of a window stopped by a graph
  error waits while the loader still holds its job) is checked by
  ``tb_sched`` and the scheduler's checker. ``top_abort_fill`` places 14
  aborts around that fill, but the ports cannot show that an abort landed
  inside it. The test requires window 1 back aborted only where
  ``RECORDS``, ``IDLE_CARRY`` or ``IDLE_INGEST`` still grows after the abort,
  and at least one placement must show that. Elsewhere either result is
  accepted, because the specification bounds neither the fill nor the
  detector reads after the carry.
- The gate-level run (``make gatesim``) has no delays, so it checks the
  logic of the test-build netlist and not its timing. Its testbench leaves
  out the relay leg gap and the parity flips, which reach inside the
  RTL, so no parity test and no relay gap measurement runs on a netlist.
- The platform's macro models give every macro the same 218 ps clock to
  output and 50 ps setup, at a typical corner only, so the macro paths of
  ``make synth`` are not slow-corner figures.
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
  sequence number a few cycles after the ``tlast`` of its last round, in the
  cycle after the ring writer commits that round (read from the RTL, not
  measured), and the specification bounds neither that delay nor the cycle of
  the swap. A swap that may run therefore meets every held
  window of its contexts that no ``SEQ`` read has shown formed, and only
  the windows shown formed before the push are held to the old bank. The
  rule that a window formed in the swap's own cycle keeps the old bank is
  not checked exactly. A window met may not carry into another window, and
  no parity fault may be stored, or the model reports a violation.
  ``top_swap_formed`` instead takes 3,000 cycles after the last ``tlast`` of
  an experiment as the bound, with results held, and then holds every window
  of that experiment to the old bank exactly.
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
  checked only to be one of the model's candidates. Every parity test
  has a single candidate, so a capture between candidates is not exercised.
  ``top_parity_pwl_heat`` stores bad words in a PWL entry and a heating
  entry that the same slots use, and checks that both tables count in every
  window that reads them. Whether the two reports meet in one cycle cannot be
  seen at the ports, so the order of first errors inside a unit is checked
  only in the unit tests of the prior generator and the commit, and between
  units in the registers' unit test. The prior generator reads a fill's
  schedule directory entry before that fill's schedule, PWL and heating
  stages run, so the directory never reports in one cycle with those three
  tables and that part of the order cannot be exercised. The specification
  does not say which entry is kept when two bad words of one table are met
  in one cycle, and no test checks it.
- The model applies the rule that a unit reads only what its result depends
  on to whole entries: a group that issues reads every word of its records,
  and every slot of a decoded window reads its whole mechanism entry, so a
  word whose bits cannot change a result (Benes switches that route only
  invalid banks, for example) still counts as read. It also takes leg 0 of a
  window stopped by a graph error as reading its gamma words. The
  specification does not say this in so many words, and no parity test
  reaches it.
- The deadline tests (``top_deadline``, ``top_deadline_order`` and
  ``top_deadline_tie``) take each window's deadline from the cycle in which
  the ``tlast`` beat of its last round was taken, and check the order of the
  results against the earliest-deadline rule exactly, ties to the lower
  context. ``top_deadline_tie`` builds equal deadlines in two to four
  contexts and deadlines one cycle apart both ways. Every window of a batch
  is formed before admission resumes and soon after its ``tlast``, so no
  top-level test reaches a window handed to the scheduler long after its
  ``tlast`` behind a full queue. The ingest's unit test checks every job's
  deadline exactly, behind a held queue and across an abort, by the rule of
  the architecture note, because the specification leaves the deadline of
  an aborted window free. The ports do not show when a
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
- The relay windows decoded at full size (``make perf-relay``, commit
  10c45f7) converge in leg 1 (``relay_full``, 128 words) or in no leg
  (``long_window_full``, 160 words, every window runs five legs), so the leg
  gap of 179 cycles at 160 words is measured on windows that commit
  unconverged. ``long_rounds``
  (680-column rounds at the test build) converges in no window either.
- The graph compiler fills every group of a full-degree template at M = 512
  (five templates in 640 records) only when it finds the rows to be
  translates on a lift that it can tile onto the banks, as for the team's
  bivariate-bicycle code. With its general placement the same graph takes
  1,072 records, so a full-degree code without that structure does not fit
  the pool of 768. The general placement gives rows about 32 distinct banks, and too few rows share no column for greedy
  grouping.
- A window's bank is free from the cycle after the last beat of its result.
  ``top_bank_release`` takes a ``TBL_DATA`` write into such a bank one edge
  before that beat, at the same edge and one or two edges after it, and the
  write must be refused up to the beat's edge and stored after it, which
  the block does. A descriptor load cannot be placed in that cycle. The ports show neither the
  cycle in which a load starts nor a bound on it after the completion or the
  ``DESC_DONE`` read that lets it start, and the model reports a load whose
  refusal may change while it may run unseen as a violation. The test
  therefore lets a waiting load start either before the beat, settled while
  the beat is still held (refused), or through a ``DESC_DONE`` read one edge
  after the beat, so that it starts in the cycle after the beat at the
  earliest (taken). Both pass. Whether the second load starts in exactly that
  cycle is not known.
- ``top_swap_fill`` lands swaps inside the prior generation of a batch's
  first window, and ends each batch with that window, so no swap meets a
  later window of a batch formed while admission is held. The ingest's unit
  test changes the bank selection in every cycle while windows are formed
  and no job is taken.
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
  abort is written a few cycles after the read that showed the wait. Held
  results hold back the carry (interface specification, Carries), so the
  test takes the wait to last over those cycles, as it did over the whole
  interval before them.
- The specification gives no depth for the scheduler's window queue, so
  ``top_abort_held_offer`` and ``top_abort_held_offer_two`` cannot show that
  the aborted windows waited before a full queue rather than in it. They
  require a placement with admission held in which the windows that a
  settled ``SEQ`` read showed formed before the abort come back aborted
  behind windows that other contexts formed earlier, which fills a queue of
  at most that many windows (the log gives the count).
- Formal: the job-queue proof proves progress unbounded (k-induction at
  depth 12) at two contexts of two jobs, against an engine model that may end
  a decode while its detector load is still held. The block's engine holds
  the decode until the detectors are read, so progress while the engine
  waits for a held load is checked only by simulation.
- The register block applies a write in the cycle after it is taken. It
  records a parity report and keeps an interrupt event of the write's own
  cycle, as the specification asks, but two rules of the same kind are not
  met, found by reading the RTL and not by a test: a ``TBL_DATA`` write taken
  in the last active cycle of a descriptor load into the same bank is
  accepted instead of refused, and a load checked in the cycle after a write
  that clears ``struct_update`` still sees the grant.
- Mutants m02 (``pg_done_q`` of the scheduler) and m37 (``ahead_valid_q``
  of the hazard scoreboard) survive and are waived as equivalent by argument
  in ``dv/mutants/waived.txt``, because their reset values cannot be seen.
  Unlike m68, no proof backs them.
- The macro-mapped build runs only in ``make macro-sim``, outside CI, and
  its RAM macro wrappers are left out of coverage
  (``dv/coverage/exclusions.txt``).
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
  perf-full`` and ``make perf-relay`` take about 17 and 5 minutes with
  ``-j4`` after a build of some 10 minutes, and stay outside CI.
- The specification does not say whether a bad heating word of a slot that
  only idle mechanisms use flags the windows that read it. The model flags a
  window only where a mechanism's LLR depends on the word, and the block
  agrees in the tests that reach these words.
- The ring tests (``top_ring_fill``, ``top_ring_mix`` and ``top_ring_stop``)
  count each context's rounds from the ports and check the ring's 128 beats
  exactly only while admission is held, when nothing is freed. The ports do
  not show when a free happens, so a free meeting round commits in one cycle
  rests on the volume of ``top_ring_mix``. The three run in build 111 only.
  ``top_ring_mix`` asks for at least one cycle in which a round is held
  back while the counts show room in every ring, and only there does its
  400-cycle check of the round port apply. Seeds 152 to 154 give one such
  cycle each, and seed 151 gives none, so it stops on that guard with no
  mismatch (see Failing tests). The stimulus reaches
  its target only barely.
  After an abort of a context with a full ring while admission is held,
  the test only logs how long the stream stays held, which the
  specification does not bound.
- ``PWL_SHIFT`` is sampled at the start of a window's prior generation, which
  the ports do not show, while the model takes it when the window is formed.
  The top-level tests therefore change it only with no window in flight
  (``top_prior_mix``). A write during a window's prior generation is checked
  only in the prior generator's unit test.
- The rule that rounds without words, or rounds that repeat the schedule of
  the round before, do not widen the bound on the prior reads of a window
  past the prior buffer is checked only by ``tb_prior_gen``. No top-level
  case sets it up. The rule that an abort never cuts a prior generation short
  has no test, because the model cannot tell from the ports whether the
  prior generation had started when the abort came.
- A window aborted after the scheduler has taken its job but before its
  prior generation starts still runs that prior generation and makes its
  reads, while the specification's sentence on a window "aborted before its
  prior generation" reads as if it made none. The ports cannot show the
  difference.
- The specification does not say what ``RELAY.solutions`` of 6 or 7 does.
  The model then runs every leg, because no window can find that many
  converged legs.
- Rules that no test checks:

  - round numbers counted modulo 2^16, because an experiment of 65,536
    rounds is too long to simulate;
  - ``ALPHA_BETA`` and ``OSD`` sampled at decode start, because the model
    takes both when the window is formed, so no test writes them under
    traffic;
  - that P of 2 and of 3 would decode the target window of
    ``top_spec_phase_change`` differently, so that test could pass on a block
    that ignored the write;
  - one result for a graph that breaks another compiler rule, because such a
    graph has no defined result for the model to predict;
  - that only the detector reads of a carry-waiting window's first three
    rounds wait for the carry, because the ports show neither, and no unit
    test requires the later rounds to be read during the wait;
  - what ``DECODE_CYCLES``, ``RECORDS``, ``EDGES``, ``STALLS``,
    ``IDLE_PRIOR``, ``IDLE_INGEST``, ``IDLE_CARRY`` and ``FIRST_PRIOR``
    count, that post-processor passes count in none of them, and that the
    engine is not idle while the post-processor runs, because the model does
    not predict these counters. ``top_decode_hold`` checks only that
    ``DECODE_CYCLES`` stays put during a carry wait, ``OSD_CYCLES`` is
    checked only to be nonzero exactly with ``OSD_WINDOWS``, and
    ``IDLE_CARRY`` is checked in the scheduler's unit test;
  - that the commit reads no word of a window flagged before decode, because
    no test stores a bad commit word that only such windows read (the
    engine's side is checked by ``top_spec_graph_cs_engine``);
  - the counters' wrap at 2^32;
  - a round beat taken in the cycle of a ``CFG0`` write that clears enable,
    and a header taken in the cycle of any write that closes its context,
    because no test places a beat at those writes (``top_abort_held_offer``
    places a ``tlast`` at a ``CMD.abort`` write only);
  - the cycle in which a write is taken when its address and data arrive in
    different cycles, at the top level, because no test places a round beat
    or an event between the two. The registers' unit test places parity
    reports and interrupt events in each handshake order;
  - that a graph error met in a later leg ends the window and leaves an
    earlier converged leg uncommitted, because every leg reads the same
    records, so a graph error always stops leg 0 in its first iteration
    (the ``top_graph_error_relay`` tests check that no later leg runs).

  A first round held behind two earlier experiments is checked only in the
  ingest's unit test, and a graph error met by a post-processor pass only in
  the engine's, as neither can be told apart or set up at the ports. A swap
  in the exact cycle of a window's formation, a write-one-to-clear meeting
  its event and a ``TBL_ERR`` write meeting a parity error are never placed
  at the top level, and are left to the ingest's and the registers' unit
  tests. The testbench's specification map lists each rule with its test or
  its reason.
- ``top_spec_rewrite_relay`` runs windows of five legs across a table bank
  swap, but the ports do not show that a leg restart landed after the swap
  itself. ``top_relay_bank`` checks that every leg of a window uses the bank
  that the window latched.
- ``tb_engine`` with ``+graph_seed=77`` fails its stimulus coverage check
  ("missed the kill or the idle start"), a check of the stimulus and not of
  the design. CI runs the default seed, which passes.
- A unit laid out alone takes its input maximums against a virtual clock
  with the latest arrival of its own tree at WC as its late latency, and its
  outputs are captured at the clock pin of one of its registers. The input
  maximums are therefore pessimistic at BC by the difference between the
  corners and at WC by the tree's skew, and the output capture is off by up
  to the tree's skew. The default budget of a third of the cycle still does
  not bound a path with logic on both sides of a port (for example
  ``eng_ing_rd_valid``, formed by logic in the graph store's loader and the
  scheduler).
- The delay line (``bp_engine_pipe``) keeps its Benes control and bank
  addresses in flip-flop stages. In its layout (``make
  pnr-bp_engine_pipe``, commit 0ebd921) 3,468 endpoints missed hold before
  the repair after clock tree synthesis, which added 14,449 buffers, and
  1,158 more followed global routing, because a unit alone sees its inputs
  from a virtual clock with one latency for both corners.

Post-processor
--------------

- At full size the post-processor solves only the windows whose decisions
  already satisfy every row. On ``full_size_osd`` (``make perf-full``,
  commit 8f7b4bd) one wrong column leaves its 8 rows unsatisfied, and those
  rows read 211 to 231 columns, past the limit of 128. Of the 20 windows, 8
  ran the post-processor: 1 was solved by the mark pass and 7 overflowed in
  the first index walk, with and without growth. Growth and the solver
  never run at that size, so the targets of about 3,000 and 6,000 cycles per
  window (README, Measured results) cover a path that cannot occur there. The run measured
  1,351 cycles per window, not split by outcome.
- ``make ler`` with the post-processor: on ``bb72_logical``, which commits 3
  of 6 rounds, it changes no failure, because none of its 1,158 flips lands
  in a committed round. On ``bb72_commit_all`` (C = W) it takes the failures
  from 223 to 98 in fixed point and from 213 to 95 in double precision.
  Growth solves more windows but removes no further failure (commit
  a9cda76, 4,000 experiments a case).
- ``top_osd_parity`` flags a graph record that fails parity in every read.
  A parity error seen only by a pass is set up only in ``tb_engine``, by a
  write into the record pool, because a record that every BP iteration has
  read cannot first fail in a pass at the ports. The same holds for a graph
  error met by a pass (row R2 of the post-processor's design review).
- ``tb_engine``'s own model of the post-processor leaves out growth, and its
  posterior check skips the windows that ran the post-processor, whose marks
  rewrite those words by design.
- The testbench checks H e = s of a converged window on the rows of its
  committed rounds, and on the whole window when it ends its experiment,
  because the decisions of the other rounds never reach the ports. Builds
  without the correction vector skip the check.
