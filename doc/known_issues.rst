Known issues
============

Each line is a failing test, a missed target, a weakness found by review or a
feature not yet built, with its reason.

Features not yet built
----------------------

- Table banks, swaps and the structural-update grant (interface
  specification, Table banks): specified, not built. Every table has one bank,
  and a table write during traffic is accepted unchecked.
- Descriptor queue: not built. ``lbv_top`` holds the DMA's request low and
  leaves its table writes, completions and beat events unconnected, so
  ``m_axi`` issues no read and tables are written through the indirect window
  only.

Failing tests
-------------

These run in ``make test`` and are reported without failing it.

- ``dir_relay_late_leg``, ``dir_relay_register``, ``dir_relay_register_100``,
  ``dir_relay_two_solutions``, ``dir_relay_lighter``, ``dir_relay_long_reset``,
  ``dir_long_leg0_reset``, ``dir_relay_counters``, ``dir_relay_long_abort`` and
  ``dir_long_leg0_abort`` (every test of the ``relay``, ``relay_reset`` and
  ``relay_abort`` kinds): ``LEGS`` and ``UNCONVERGED`` read zero.
  Every result packet of these tests matches the model, and the tests fail
  only at the final read of ``LEGS``. The register sweep of the other tests
  leaves these two counters out until they count. The two abort tests check
  the abort outcome after these reads. When run with
  ``+verilator+error+limit+10``, they report only the two counters.

Missed targets
--------------

- Clock: the block does not yet close at 2,222 ps. At commit 5bca138 the
  scoreboard and the prior generator meet the clock, but ``make synth`` fails
  by -130.3 ps from the scheduler's ring-free output to the ingest ring's
  used count (``u_sched.sch_ing_free`` to ``u_ingest.u_ring.used_q``), ``make
  synth-test`` by -64.6 ps in the ingest window (``u_parse.evt_head_q`` to
  ``u_window.exp_q``) and ``make synth-graph_store`` by -38.9 ps in the issue
  sequencer (``u_seq.round_q`` to ``u_seq.active_q``). None of these paths
  was touched by the scoreboard and prior generator changes, and the window
  and sequencer paths passed in earlier runs, so they need margin of their
  own. The scoreboard lookup meets
  the full-size layout estimate with only 3 ps to spare. ``doc/synthesis.rst``
  has the figures.
- Table load rate: the requirement of one ``m_axi`` beat per cycle into the
  tables is not met. The table bus carries one 32-bit word per cycle, so a
  load runs at one 128-bit beat every four cycles (4,096 words in 4,105 cycles
  in the DMA unit test).
- Edge utilization and cycles per iteration: ``make perf-full`` measured
  75.2% and 1,189 cycles on ``full_size`` (the graph compiler's packing, two
  contexts, 20 windows) and 75.8% and 1,139 cycles on ``full_size_tiles``
  (every group full, one context, 10 windows), against at least 85% and
  about 1,100, so the target fails. Every result matched the reference
  model. The cycles go as
  follows, as shares of ``DECODE_CYCLES``:

  .. list-table::
     :header-rows: 1

     * - Case
       - Issue
       - Hazard stalls
       - Sweeps and leg ends
       - Lane fill of the issued records
     * - ``full_size``
       - 95.9%
       - 1.6%
       - 2.6%
       - 78.4%
     * - ``full_size_tiles``
       - 79.5%
       - 15.7%
       - 4.8%
       - 95.3%

  The compiler keeps the columns of a round 19 cycles apart by leaving
  groups partly filled (158 records per round where 128 suffice). Filling
  every group moves the loss into hazard stalls instead (178 cycles per
  iteration, 168 inside phases and 22 at seams in the compiler's model).
  With W = 8 and P = 2 a round's next group issues 8 cycles after its last,
  while a write becomes readable 20 cycles after issue, and nearly every pair
  of groups of a full-degree round at M = 512 shares a column. The
  compiler's model of ``full_size_tiles`` gives 81.7% per interior iteration
  at ``LatPipe`` = 19, 86.3% at 15 and 88.7% at 13. Reaching the target
  therefore needs full groups from the compiler together with a shorter loop
  from issue to a readable write, or an issue order that returns to a round
  less often than every 8 cycles.
- Priors wait for the carry with one context: on ``full_size_tiles``
  ``IDLE_PRIOR`` counted 9,185 cycles over 9 window switches, about the
  1,049 cycles of ``FIRST_PRIOR`` each time. A window's job is formed only
  once the previous window's carry is applied, so its prior generation starts
  after the previous decode ends, and each switch also runs an export-only
  and a load-only sweep (282 cycles per window outside issue and stalls,
  against 162 with two contexts). Priors do not depend on the carry, so
  forming the job before it and holding only the detector load would hide
  them. With two contexts (``full_size``) the count is 0.
- Zero-wait target: ``make perf`` measured 0 idle cycles waiting for priors,
  detectors and carries over the 32 windows of the 2,048-column case, but
  ``IDLE_CARRY`` counts nothing because the ingest does not yet tell the
  scheduler that a context's next window waits for its carry.
- Coverage: ``make coverage`` measured 97.8% of lines and 98.1% of branches
  on ``rtl/`` over the unit tests and the 42 passing top-level tests, but it
  is not yet in CI, and the checkers hold no cover points, so the test plan's
  cover points are not measured.
- Formal: the job-queue proof (``dv/formal/sched``) is bounded, not
  unbounded. It runs two contexts of two jobs to 22 cycles for order, loss,
  duplication, the structural grant and progress, and to 14 cycles for the
  deadline rule, which is not enough for a context's queue to fill and drain
  twice. Induction was not tried, because the job RAM and the unreset
  deadline flops start from any value and would need invariants that tie them
  to the queue pointers.
- Relay leg gap: a leg ends ``words`` + ``LatPipe`` + 4 cycles before the
  next one starts, 183 cycles for a full-size window of 160 words, against the
  target of at most ``SlotWords`` + ``LatPipe`` (179). The drain waits the
  whole ``LatPipe`` after the last issue, and the next leg starts only after
  the sweep's last write.

Weaknesses
----------

- The reference model does not predict ``TBL_ERR`` or
  ``IRQ_STATUS.parity_error``, and does not flag a window for bad parity in
  the leg table or the commit tables. Tests use no bad-parity words at the top
  level.
- The ``row_shapes`` case never converges, in the fixed-point model and in
  double-precision BP alike, because most of its columns have degree one, so
  its checks of convergence are weak.
- No top-level test compares ``IDLE_CARRY`` with an expected value. The
  count is checked only in the scheduler's unit test, and ``make perf``
  reads 0 on the four-context case.
- The ingest's unit test checks ``ing_sch_carry_wait`` one way only: a
  context may report a wait only while a carry is owed to it, or up to 40
  cycles after the carry's last beat, because the carry queues behind round
  commits. A missing report is not detected there.
- No relay case has two converged legs of equal weight with different
  decisions, so the tie rule (the earliest solution is committed) is seen only
  with identical solutions. A seed search over about 2,000 windows found none.
- The relay tests that land a reset or an abort inside a leg rely on leg 0
  ending within 800 cycles of the previous result, which the specification
  does not bound. A target window that ends before the reset or abort fails
  the test.
- Windows stopped by a graph error end in their first iteration, so the check
  of their partial hard decisions is weak.
- With the graph compiler's packing a full-degree template at M = 512 takes
  158 records, so five such templates (790 records) would not fit the pool of
  768. ``full_size`` therefore uses one template set for both round parities.
  Only ``full_size_tiles`` loads five templates of 128 records.
- No window above 128 slot words has been decoded, so the 160 words per bank
  of DR11 are not yet exercised beyond 128.
- The full-size build simulates at about 300 cycles per second, so ``make
  perf-full`` takes about 15 minutes with ``-j2`` and stays outside CI.
