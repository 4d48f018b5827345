Known issues
============

Each line is a failing test, a missed target, a weakness found by review or a
feature not yet built, with its reason.

Features not yet built
----------------------

- Parity at the top level: the reference model does not predict ``TBL_ERR``,
  ``IRQ_STATUS.parity_error`` or the ``parity_error`` flag of a window, and no
  top-level test stores a bad-parity word, because nothing at the ports can.
  A testbench hook that flips the parity bit of one table-bus write is needed
  first. Parity reporting is tested only in unit tests, among them the
  registers' test of ``TBL_ERR`` with two errors in one cycle.
- Decode start ahead of the detector load: a window is formed once its
  rounds are in the ring, and only its detector load waits for the carry of
  the window before it. Its decode still starts only after that load, so with
  one context a window switch runs an export-only and a load-only sweep with
  the commit, the carry and the load in between (see the missed targets). The
  load-only sweep reads the new window's priors and not its detectors, which
  are first needed at its first issue, so the engine could take the start as
  the export sweep begins and hold only the first leg until the load is done.
  The start takes the window's words, rows and layout error from the loader,
  so the loader's layout walk would first have to be split from its detector
  fill. A carry reaches only the first three rounds of a window, so the other
  rounds could also be loaded before it.
- Synthesis reads the RAM wrappers without the macro mapping, so arrays over
  4,096 bits are cut to one word there. ``make macro-sim`` runs the mapped
  build in simulation only.

Failing tests
-------------

None. Every line of ``dv/tests/top_tests.txt`` passes in ``make test``.

Missed targets
--------------

- Clock: the block does not yet close at 2,222 ps. ``make synth-test`` at
  commit 74d8701 and ``make synth-graph_store`` at cee48e0 (the same graph
  store sources) meet the clock with no failing endpoint, and ``make synth``
  at 74d8701 no longer fails on the ring free (worst register path
  +88.0 ps). The full-size run fails by -59.9 ps at 2 endpoints
  on the port path from ``m_axi_rvalid`` through the DMA's word count
  decrement into ``u_dma.words_left_q``, which synthesis built as a ripple
  chain. The DMA was not changed, and the path passed in earlier runs.
  ``doc/synthesis.rst`` has the figures.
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
- Engine idle with one context: ``make perf-one`` (``cols2048_one``, 16
  windows of 5.4 iterations on average) counts ``IDLE_PRIOR`` 0,
  ``IDLE_INGEST`` 180 and ``IDLE_CARRY`` 463 over 15 window switches, against
  a target of zero for priors and detectors. Before windows were formed ahead
  of their carry the same run counted 2,325, 0 and 562. The next window's
  detector load can start only once the carry is applied, and takes about 12
  cycles per switch at this size, so the target fails. Cycles per iteration
  (374.5) and the cycles per window outside issue and stalls (64.0) did not
  change. On ``full_size_tiles`` ``make perf-full`` counted, before the
  change, ``IDLE_PRIOR`` 8,152 and ``IDLE_CARRY`` 1,708 over 9 window
  switches (``FIRST_PRIOR`` 1,051), with 269.4 cycles per window outside
  issue and stalls against 162.1 with two contexts. It has not been rerun
  since.
- Relay leg gap: a leg ends ``words`` + ``LatPipe`` + 4 cycles before the
  next one starts, 183 cycles for a full-size window of 160 words, against the
  target of at most ``SlotWords`` + ``LatPipe`` (179). The drain waits the
  whole ``LatPipe`` after the last issue, and the next leg starts only after
  the sweep's last write.
- Clock after the last merges: the abort hold adds a path from the register
  write decode to ``s_axis_syn_tready``, and ``make synth`` has not been rerun
  since, so its timing is not known.
- DMA bursts are at most 16 beats, so that two bursts outstanding fit the
  32-beat buffer with room reserved for every beat. AXI4 allows 256, and no
  test issues a longer burst.

Weaknesses
----------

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
- No top-level test compares ``IDLE_CARRY`` with an expected value. The
  count is checked in the scheduler's unit test, ``make perf`` reads 0 and
  ``make perf-one`` reads it without a target.
- The ingest's unit test checks ``ing_sch_carry_wait`` one way only: a
  context may report a wait only while a carry is owed to it, or up to 40
  cycles after the carry's last beat, because the carry queues behind round
  commits. Its mock scheduler sends a window's whole carry before it loads
  the next window, so a missing report shows only as detectors read while the
  carry's last beat still waits in the ingest.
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
- Formal: the job-queue proof (``dv/formal/sched``) is bounded, not
  unbounded. It runs two contexts of two jobs to 22 cycles for order, loss,
  duplication, the structural grant and progress, and to 14 cycles for the
  deadline rule and the rule for jobs that wait for their carry, which is not
  enough for a context's queue to fill and drain twice. Induction was not
  tried, because the job RAM and the unreset deadline and sequence flops
  start from any value and would need invariants that tie them to the queue
  pointers.
