Known issues
============

Each line is a failing test, a missed target, a weakness found by review or a
feature not yet built, with its reason.

Features not yet built
----------------------

- Relay controller (legs 1 to 4, restart sweep, solution weight, best and
  candidate buffers): not built. Every window runs leg 0, so ``RELAY.enable``
  has no effect yet.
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

- The hazard scoreboard keeps its own copy of the issued bank addresses for
  ``LatPipe - 1`` cycles (a 32 x 1,152-bit RAM), although the engine already
  forms the same addresses at t+18. Connecting the two removes the copy.
- The reference model does not predict ``TBL_ERR`` or
  ``IRQ_STATUS.parity_error``, and does not flag a window for bad parity in
  the leg table or the commit tables. Tests use no bad-parity words at the top
  level, because nothing at the ports can store a word with bad parity. A test
  hook on the table bus is needed first.
- A load that ends in a read error leaves a number of its words in the table
  that depends on the DMA's buffer. The model writes the words of the beats
  before the error, and the tests load such a table again before any window
  uses it, so which words were kept is not checked.
- ``top_deadline`` checks only the first window of each context, and only
  where the deadlines, bracketed by the ``SEQ`` reads, do not overlap. Ties
  between contexts are not reached, because windows of two contexts cannot be
  formed in the same cycle from one stream.
- The specification does not say whether a refused swap, or a descriptor of
  an unknown kind, raises ``IRQ_STATUS.table_refused``. The model raises it
  for every refused load and for an unknown kind, and not for a refused swap.
- The model runs a descriptor when it is pushed, so the tests never let a
  ``TBL_DATA`` write meet a running load, a swap meet the forming of a window,
  or ``CTRL.struct_update`` fall during a structural load. Those races are
  left to the unit tests.
- The ``row_shapes`` case never converges, in the fixed-point model and in
  double-precision BP alike, because most of its columns have degree one, so
  its checks of convergence are weak.
- Windows stopped by a graph error end in their first iteration, so the check
  of their partial hard decisions is weak.
