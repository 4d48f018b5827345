Known issues
============

Each line is a failing test, a missed target, a weakness found by review or a
feature not yet built, with its reason.

Features not yet built
----------------------

- Table banks, swaps and the structural-update grant (interface
  specification, Table banks): specified, not built. Every table but the leg
  table has one bank, and a table write during traffic is accepted unchecked.
- Deadline ordering in the scheduler: not built. The scheduler takes the
  oldest job among free contexts.
- DMA and descriptor queue: not built. ``m_axi`` is tied off (``arvalid`` low,
  ``rready`` high) and tables are written through the indirect window only.
- Mapping of the RAM wrappers to the ASAP7 macros: not built. Every wrapper is
  the behavioural array, so synthesis builds flops for small arrays and cuts
  large ones.

Failing tests
-------------

These run in ``make test`` and are reported without failing it.

- ``dir_relay_counters`` and every test of the ``relay``, ``relay_reset`` and
  ``relay_abort`` kinds: ``LEGS`` and ``UNCONVERGED`` read zero, because the
  registers do not yet count the engine's ``legs`` and ``unconverged``
  events. The register sweep of the other tests leaves these two counters out
  until they are built. In ``dir_relay_late_leg``, ``dir_relay_register``,
  ``dir_relay_two_solutions``, ``dir_relay_lighter``,
  ``dir_relay_long_reset`` and ``dir_long_leg0_reset`` every result matched
  the model before the counter read failed.
- ``dir_relay_long_abort`` (case ``relay_long_legs``): the round header after
  the ``CMD.abort`` write is taken in the first cycle, and the test ends on
  the stall watchdog with two results of context 0 outstanding, as
  ``dir_long_leg0_abort`` below does with leg 0 alone.
- ``dir_long_leg0_abort`` (case ``long_leg0``): a first round taken in the
  first or second cycle after the ``CMD.abort`` write is lost. The new
  experiment's windows never send a result, and the test ends on the stall
  watchdog. From the third cycle on the round opens the experiment as the
  specification requires. ``dir_long_leg0_reset`` fails only on the counters
  above.

Missed targets
--------------

- Clock: after two attempts the block does not close at 2,222 ps. The best
  figures are those of the second attempt in ``doc/synthesis.rst``: ``make
  synth-test`` fails by -152 ps in the schedule path of the prior generator,
  and ``make synth-graph_store`` by -83 ps from the write-stage ports through
  the scoreboard clear into the issue registers. ``make synth`` at full size
  (-189 ps in the first attempt) was not rerun after the ingest fixes.
- Edge utilization: 9.3% measured by ``make perf`` on the four-context
  [[72,12,6]] case (windows of 4 rounds, mostly stalls and sweeps), against
  the target of 85% on a full-size graph, which has not been measured. The
  graph compiler reaches a lane fill of at most 75% on that code, because at
  most 12 of its 36 rows per round are disjoint.
- Zero-wait target: measured only on the four-context [[72,12,6]] case, not
  on the 2,048-column graph, and ``IDLE_CARRY`` counts nothing because the
  ingest does not yet tell the scheduler that a context's next window waits
  for its carry.
- Coverage: ``make coverage`` measured 97.8% of lines and 98.1% of branches
  on ``rtl/`` over the unit tests and the 42 passing top-level tests, but it
  is not yet in CI, and the checkers hold no cover points, so the test plan's
  cover points are not measured.
- Relay leg gap: a leg ends ``words`` + ``LatPipe`` + 4 cycles before the
  next one starts, 183 cycles for a full-size window of 160 words, against the
  target of at most ``SlotWords`` + ``LatPipe`` (179). The drain waits the
  whole ``LatPipe`` after the last issue, and the next leg starts only after
  the sweep's last write.
- Formal: only the hazard scoreboard has a proof. The proof of job-queue
  ordering is not written yet.

Weaknesses
----------

- The hazard scoreboard keeps its own copy of the issued bank addresses for
  ``LatPipe - 1`` cycles (a 32 x 1,152-bit RAM), although the engine already
  forms the same addresses at t+18. Connecting the two removes the copy.
- The reference model does not predict ``TBL_ERR`` or
  ``IRQ_STATUS.parity_error``, and does not flag a window for bad parity in
  the leg table or the commit tables. Tests use no bad-parity words at the top
  level.
- The ``row_shapes`` case never converges, in the fixed-point model and in
  double-precision BP alike, because most of its columns have degree one, so
  its checks of convergence are weak.
- No relay case has two converged legs of equal weight with different
  decisions, so the tie rule (the earliest solution is committed) is seen only
  with identical solutions. A seed search over about 2,000 windows found none.
- The relay tests that land a reset or an abort inside a leg rely on leg 0
  ending within 800 cycles of the previous result, which the specification
  does not bound. A target window that ends before the reset or abort fails
  the test.
- Windows stopped by a graph error end in their first iteration, so the check
  of their partial hard decisions is weak.
