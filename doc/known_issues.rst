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
  specification, Table banks): the scheduler's grant, the ingest's bank latch
  and the formation and release events are built, but the registers do not
  drive or read them yet. ``lbv_top`` ties ``regs_sch_struct_req`` and
  ``regs_ing_tbl_bank`` to zero and leaves the grant and the bank events
  unread, so every table still has one bank and a table write during traffic
  is accepted unchecked.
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
  on the 2,048-column graph.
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
- No top-level test compares ``IDLE_CARRY`` with an expected value. The
  count is checked only in the scheduler's unit test, and ``make perf``
  reads 0 on the four-context case.
- The ingest's unit test checks ``ing_sch_carry_wait`` one way only: a
  context may report a wait only while a carry is owed to it, or up to 40
  cycles after the carry's last beat, because the carry queues behind round
  commits. A missing report is not detected there.
- Windows stopped by a graph error end in their first iteration, so the check
  of their partial hard decisions is weak.
