Known issues
============

Each line is a failing test, a missed target, a weakness found by review or a
feature not yet built, with its reason.

Features not yet built
----------------------

- Relay controller (legs 1 to 4, restart sweep, solution weight, best and
  candidate buffers): not built. Every window runs leg 0, so ``RELAY.enable``
  has no effect yet.
- Table banks, swaps and the structural-update grant (interface
  specification, Table banks): specified, not built. Every table has one bank,
  and a table write during traffic is accepted unchecked.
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

- ``dir_memory_sign`` and ``dir_memory_sign_bp`` (case ``memory_sign``): need
  relay legs 1 and 2, which are not built.
- ``dir_relay_all_fail`` and ``dir_relay_all_fail_noheat`` (case
  ``relay_all_fail``): need relay legs 1 to 4, which are not built.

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
- Formal: only the hazard scoreboard has a proof. The proof of job-queue
  ordering is not written yet.

Weaknesses
----------

- The reference model does not predict ``TBL_ERR`` or
  ``IRQ_STATUS.parity_error``, and does not flag a window for bad parity in
  the leg table or the commit tables. Tests use no bad-parity words at the top
  level.
- The ``row_shapes`` case never converges, in the fixed-point model and in
  double-precision BP alike, because most of its columns have degree one, so
  its checks of convergence are weak.
- Windows stopped by a graph error end in their first iteration, so the check
  of their partial hard decisions is weak.
