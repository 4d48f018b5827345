Known issues
============

Each line is a failing test, a missed target, a weakness found by review or a
feature not yet built, with its reason.

Features not yet built
----------------------

- Prior generation ahead of the carry: a window's job is formed only once the
  previous window's carry is applied, so with one context its priors cannot
  overlap the previous decode (see the missed targets).

Failing tests
-------------

The lines marked ``known-fail`` in ``dv/tests/top_tests.txt`` run in ``make
test`` without failing it. Every other line passes.

- ``top_dma_rate``: the DMA still loads one beat every four cycles in bursts of
  at most 16 beats. With no gaps and an address-to-data latency of 24 cycles,
  the graph record load of 2,592 beats completed 10,397 cycles after its first
  ``arvalid``, against the limit of 2,624 (beats + 8 + latency).
- ``top_dma_partial``: under the previous rule the DMA writes no further word
  once an error response arrives, so the words of the beats still in its
  buffer are lost and a failed load leaves fewer words than the beats before
  the error. The first window decoded on the partly loaded tables reports
  other flips than the model (0x36D against 0x508). ``top_dma_partial_clean``
  reaches the same tables with clean loads and passes.
- ``top_parity_graph``: under the previous rule the block counts one error
  per read cycle, and it counted 33 for the bad graph record that 9 windows
  of 31 iterations in all read, against the count of 9 now required.
- ``top_parity_pwl``: under the same rule the block counted 120 for the bad
  PWL entry behind 1,998 idle-prior lookups, against the count of 10 now
  required.
- The other ``top_parity_`` lines have not yet been run with the exact
  count, the ``IRQ_STATUS`` comparison and ``IRQ_ENABLE.parity_error`` set,
  and ``top_parity_graph_two``, ``top_parity_two_tables`` and
  ``top_parity_leg_many`` are new.

Missed targets
--------------

- Clock: the block does not yet close at 2,222 ps. ``make synth``, which now
  maps the arrays over 4,096 bits to the platform's macros, fails by
  -265.3 ps at 45 endpoints on commit b7fa8bf, and ``make synth-test`` by
  -355.7 ps at 16. No path at a macro pin fails. The failing paths are the
  ingest's job sums (``u_ingest.u_issue.job_q``, -265.3 ps), the sweep's
  weight sums (``u_vnu.u_sweep.group_s3``, -172.5 ps), the DMA port path from
  ``m_axi_rvalid`` into ``credits_q`` (-110.2 ps, -355.7 ps in the test
  build), the scheduler's pick (``u_sched.pick_ctx_q``, -64.0 ps, -106.1 ps in
  the test build), the window's index sum into ``u_ring.cbuf_valid_q``
  (-46.4 ps) and, in the test build only, the graph store sequencer into
  ``u_seq.round_ends_q`` (-40.2 ps). These units are being changed on other
  branches and were left as they are. The abort hold path to
  ``s_axis_syn_tready`` meets the clock (+639.6 ps at that port). The layout
  estimate meets the clock in both runs (+52 ps and +62 ps).
  ``doc/synthesis.rst`` has the figures.
- Table load rate: the requirement of one ``m_axi`` beat per cycle into the
  tables is not met. The table bus carries one 32-bit word per cycle, so a
  load runs at one 128-bit beat every four cycles (4,096 words in 4,105 cycles
  in the DMA unit test, and 2,592 beats in 10,397 cycles in ``top_dma_rate``).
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
- Relay leg gap: a leg ends ``words`` + ``LatPipe`` + 4 cycles before the
  next one starts, 183 cycles for a full-size window of 160 words, against the
  target of at most ``SlotWords`` + ``LatPipe`` (179). The drain waits the
  whole ``LatPipe`` after the last issue, and the next leg starts only after
  the sweep's last write.
- DMA bursts are at most 16 beats, so that two bursts outstanding fit the
  32-beat buffer with room reserved for every beat. AXI4 allows 256, and no
  test issues a longer burst.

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
  count is checked in the scheduler's unit test, and ``make perf`` reads 0.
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
- Parity at the top level: where the specification does not fix the order of
  first errors (the prior generator's slots, the prior generator against the
  engine, and windows in flight together), the capture in ``TBL_ERR`` is
  checked only to be one of the model's candidates. Every parity test so far
  has a single candidate, so a capture between candidates is not exercised.
  No top-level case makes two units or two tables meet in one
  cycle, so that rule is checked only in the registers' unit test.
- The model applies the rule that a unit reads only what its result depends
  on to whole entries: a group that issues reads every word of its records,
  and every slot of a decoded window reads its whole mechanism entry, so a
  word whose bits cannot change a result (Benes switches that route only
  invalid banks, for example) still counts as read. It also takes a window
  flagged before decode as reading no word, prior tables included, and leg 0
  of a window stopped by a graph error as reading its gamma words. The
  specification does not say these in so many words, and no parity test
  reaches the last two.
- The parity hook forces the table bus for one edge with every assertion
  off, and cannot flip a write followed at once by another, so words loaded
  by the DMA are never stored with bad parity in a top-level test.
- The full-size build simulates at about 300 cycles per second, so ``make
  perf-full`` takes about 15 minutes with ``-j2`` and stays outside CI.
- Formal: the job-queue proof (``dv/formal/sched``) is bounded, not
  unbounded. It runs two contexts of two jobs to 22 cycles for order, loss,
  duplication, the structural grant and progress, and to 14 cycles for the
  deadline rule, which is not enough for a context's queue to fill and drain
  twice. Induction was not tried, because the job RAM and the unreset
  deadline flops start from any value and would need invariants that tie them
  to the queue pointers.
