Design review
=============

Reviewers who had no part in the design worked concrete cases through it and
reported the faults they could show. The table keeps each finding, the fix
taken into the design and specification, and the test or run that covers it,
or says that none does. A test named here is one that exists in the
repository and passes, unless the known-issues list says otherwise.

The first table also holds the reviews of the mapping onto the RAM macros
(rows M1 to M4), of the decode start ahead of the detector load (S1 to S9)
and of the proposed commit start with the export sweep, which is not built
(C1 to C5). Each later review has a section of its own below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Convergence counted at read. The last counted row's own write-back
       flips a column after issue stops, and the window is reported converged
       with H e different from the syndrome.
     - critical
     - Rows are credited at write-back when satisfied and flip-free. Any flip
       or unsatisfied row resets the count, and the write-backs of later
       groups are cancelled once the count completes.
     - ``tb_conv`` (a flip in the last counted row), ``top_last_row_flip``,
       the pipeline model (``make model``)
   * - DR2
     - The memory term changes the sign of P at the first read of an
       iteration. Comparing P_new with P' misses the flip, so convergence is
       declared wrongly.
     - high
     - The stored sign travels beside P' through the read network, and a
       flip compares P_new with the stored sign.
     - ``tb_vnu`` (stored sign beside P'); ``dir_memory_sign`` and ``dir_memory_sign_bp`` (relay legs 1 and 2 after leg 0, every leg with a nonzero gamma, where the sign changes were counted); ``dir_memory_sign_leg0`` (leg 0 alone)
   * - DR3
     - With C = W the carry for round W returns before that round arrives and
       is overwritten when the round is written.
     - high
     - A per-context carry buffer tagged with target rounds, applied when the
       round is in the ring or as it is written. The next window waits for
       its carry.
     - ``top_bb72_c_eq_w``, ``top_bb72_c_w_minus_1``, ``tb_ingest`` (carries before and after their round)
   * - DR4
     - An idle context never reaches a window start and pins the old bank.
       A swap pushed after a load can take effect mid-load.
     - high
     - A swap takes effect at once for a context with nothing queued or in
       flight, only latched windows hold a bank, and swaps travel through the
       descriptor queue and are refused after a load error.
     - ``top_idle_swap`` (idle contexts swap at once, a swap after a failed
       load is refused), ``top_dma_errors``, ``top_desc_queue`` (a swap
       behind its loads)
   * - DR5
     - A structural table load meets a window start, and the window decodes
       a half-written template whose words all pass parity.
     - high
     - A host-requested structural update stops admission, drains the windows
       in flight, then accepts the writes. Other structural writes are
       refused whole.
     - ``top_struct_update`` (structural writes without the grant refused, an
       update requested while windows run), ``top_reset_update``,
       ``top_deadline``
   * - DR6
     - A short round packet is half written to the ring and the previous
       vector, and the context hangs or decodes a corrupted syndrome.
     - high
     - Rounds are staged and committed only at a clean tlast. A dropped
       round truncates the experiment with a flagged last window, and the
       context then accepts only a first-round header. A host abort flushes
       with flagged results.
     - ``top_bad_packets``, ``top_bad_packets_c_eq_w``, ``top_one_round_bad_packets``, ``tb_ingest``, the window model (``make model``)
   * - DR7
     - Passes in ascending round order read each column several times within
       the pipeline latency, so an iteration takes about 1,984 cycles.
     - critical
     - Rounds are interleaved group by group within P phases, and the graph
       compiler keeps a reuse distance of L and reports the stalls left.
     - the graph compiler's reuse and stall report (``make cases``, and the README of each throughput case); ``make perf-full`` on compiler output at full size (1,016 cycles per iteration on ``full_size`` and 973 on ``full_size_tiles``, at commit 10c45f7)
   * - DR8
     - Rows of 8 edges take a whole 16-lane processor cycle, and utilization
       falls to about 25%.
     - high
     - Each processor carries two rows of up to 8 edges as two 8-lane halves
       sharing one check-state word.
     - ``tb_cnp`` (paired short rows), ``top_row_shapes``
   * - DR9
     - Serial prior generation is slower than a one-iteration decode on the
       2,048-column graph, so the BP array waits.
     - high
     - Slot fill 32 per cycle, double-buffered and overlapped with the merge,
       skipped when the schedule repeats. Idle counting starts at the first
       decode.
     - slot fill built and tested in ``tb_prior_gen``; ``make perf`` measures zero idle cycles over 32 windows of the 2,048-column case ``cols2048``, also with every window converging in one iteration (commit 10c45f7); ``top_cols2048``
   * - DR10
     - At M = 1,024 five templates need 1,280 records against a pool of 512.
     - high
     - M is capped at 512 and the pool holds 768 records.
     - ``tb_regs`` (M above 512 refused); ``make perf-full`` (commit 10c45f7) loads five templates of 128 records at M = 512 as the graph compiler packs them (640 records) and decodes windows that use all five against the model. A full-degree code without translate structure still takes 1,072 records (known issues)
   * - DR11
     - 24 rounds of 680 columns fit 16,384 columns but need 18,432 aligned
       slots.
     - medium
     - 160 words per bank (20,480 slots).
     - ``top_bb144`` (216 columns per round); ``top_long_rounds`` (680-column rounds filling the test build's 24 words); ``make perf-relay`` (``long_window_full``, 160 words at full size, against the model, commit 10c45f7)
   * - DR12
     - 256 schedules of 256 slots need 65,536 entries per bank.
     - medium
     - 65,536 schedule entries per bank.
     - ``top_schedules`` (all 256 directory entries and 65,536 schedule
       entries loaded, schedule ID 255 used); the full-size schedule table
       elaborates (``make lint``, ``make elab``)
   * - R1
     - Two contexts select bank A. Context 0 swaps to B and the host loads A
       while context 1 is between windows. Context 1's next window latches A
       halfway through the load and decodes a mixture of old and new tables.
     - high
     - A bank is in use while any enabled context selects it, any pending
       swap names it or any window holds it, and a load into a bank in use is
       refused whole.
     - ``top_bank_share`` (two contexts on bank 0, one swapped away, then a
       load and window writes into bank 0 refused), ``top_table_rewrite``
   * - R2
     - A bad packet ends an experiment while a window is in decode. The new
       experiment's round 4 receives the old window's carry and decodes a
       false syndrome.
     - high
     - Windows and carries carry an experiment tag, and a carry whose
       experiment has ended is discarded.
     - ``tb_ingest`` (stale carry discarded), ``top_stale_carry``, ``top_stale_carry_abort``, the window model (``make model``)
   * - R3
     - A group of two records completes the count at its first record, and
       the second record of the same group then flips a column of a 32-edge
       row. The window is reported converged with H e different from the
       syndrome.
     - high
     - Completion is decided only at the end of a group, after its last
       record.
     - ``tb_conv`` (a flip in the second record after a completed count), ``top_last_row_flip``
   * - R4
     - A window of one round is both window start and experiment end, but the
       position table offers only one of them, so the decoder uses a graph
       with impossible faults.
     - medium
     - The position of a round has a start kind and an end kind, so a
       one-round window has its own entry.
     - ``top_one_round_windows``, ``top_hp_small``
   * - M1
     - The macro mapping table gave the solution buffers a fill of 31% (it is
       62.5%) and the prior halves a write rate of 128 priors a cycle (it is
       16), and left out the 896 flops that stage a prior word.
     - low
     - The table was corrected and counts the staging flops.
     - ``make synth`` (316 macros at commit 77088d4)
   * - M2
     - A context is enabled while a DMA load into its selected bank runs, and
       its slot fill reads an entry in the cycle the load writes it. A
       single-port schedule RAM would return another word than the flops did.
     - medium
     - The fill waits out every cycle in which the table bus writes the bank
       it reads, in every build, and reads the word written. The
       specification says so under Table banks.
     - ``tb_prior_gen`` (``test_fill_meets_load``)
   * - M3
     - In the case of M2 the DMA writes the bank on every beat, so prior
       generation of every context waits until the load ends.
     - low
     - None. The wait is listed in the known issues.
     - ``tb_prior_gen`` (``test_fill_meets_load``), as for M2
   * - M4
     - Two check-state entries packed in one register-file word let a read of
       one entry meet the masked write of the other in the same cycle, which
       the platform's macro does not define.
     - low
     - The packing was dropped, and the check state keeps one entry to a
       word.
     - ``tb_cnp``
   * - S1
     - With the decode start ahead of the detector load, a load taken after
       its job was aborted holds the single loader until a carry that the
       shared ingest event queue can no longer deliver, and every context
       stops.
     - critical
     - A load whose job is already aborted is cancelled at its take, and a
       cancelled load is never held.
     - ``tb_sched`` (abort phases), the job-queue proof of ``make formal``
       (its loader ends a held load only after the hold falls)
   * - S2
     - An abort between the offer and the take of a decode start finds no
       solution slot to mark, so the window is committed as a normal result.
     - high
     - The slot is marked aborted at the start or at a later cancel, and the
       cancel reaches the loader in the same cycle.
     - ``tb_sched`` (commit flags), ``tb_engine`` (a cancelled window)
   * - S3
     - A job that skips its load never signals its layout done, so its
       decode start is never offered and the block hangs.
     - high
     - A skipped job starts once its ring free is sent.
     - ``tb_sched`` (skipped windows), ``lbv_sched_chk``
   * - S4
     - The end of a cancelled fill is not defined, so the loader record and
       the structural grant can wait for ever.
     - medium
     - A cancelled fill ends with ``eng_sch_loaded``.
     - ``tb_engine``, ``lbv_sched_chk``
   * - S5
     - While a started window waits for its detectors, the idle counters look
       at the next job in preparation and count the wait as priors or carry.
     - medium
     - The engine raises the idle event while a started window waits, and
       the scheduler counts only while no start is outstanding.
     - ``tb_sched`` (idle model), ``make perf``, ``make perf-one``
   * - S6
     - ``DECODE_CYCLES`` counts the detector wait as decode.
     - medium
     - The decode count is held while the engine waits for detectors.
     - ``lbv_bp_engine_chk`` (the count held in every cycle of a detector
       wait and taken in every other cycle of a window, in every test that
       binds it); ``tb_engine`` (a window whose head is held past its load
       sweep and one whose detectors are in before its start, each against
       the count the rule gives); ``top_decode_hold``
   * - S7
     - The scheduler checker and the job-queue proof still describe a load
       that ends before its job's start.
     - medium
     - The checker rules and the proof's loader follow the new handshake.
     - ``make formal``, ``lbv_sched_chk`` in every test
   * - S8
     - A loaded ring free and a skip free of another context meet on the one
       free port, and one is lost.
     - low
     - The loaded free goes first and the skip free waits in its own
       register.
     - ``tb_sched`` (ring-free checks)
   * - S9
     - The race table of the specification still says that a window in decode
       finishes normally when its context is aborted.
     - low
     - A row for a started window whose detectors are not all read was added.
     - none (document)
   * - C1
     - The commit takes a window one cycle after its export pulse. The
       registered ``sch_cmt_exported`` still reflects the window before and
       reads high, so the walk fetches word 0 in the cycle the sweep writes
       it and commits the old word.
     - high
     - The take carries "done already arrived", and the commit uses a rise of
       ``sch_cmt_exported`` only from the second cycle after the take.
     - none yet (proposal not built)
   * - C2
     - A window commits 80 of 160 words and is the last before a structural
       request. Its result ends near cycle 100 while its sweep runs to 164,
       so the grant would rise with the window still in decode.
     - medium
     - The grant also waits for every decode start to be answered by its
       done.
     - none yet (proposal not built)
   * - C3
     - A window stopped by a graph error does not wait for its head fill. A
       host abort during that fill cancels the load but marks the window too
       late, so its result goes out with ``graph_error`` and without
       ``aborted``. This holds for the built design as well, and the proposal
       widens the gap.
     - high
     - The commit start waits until the loader no longer holds the window's
       job (after ``eng_sch_loaded``), in the built design and in the
       proposal.
     - ``tb_sched`` (aborts after a layout error), ``lbv_sched_chk``;
       ``top_abort_fill`` places aborts around the fill but cannot show one
       inside it (known issues)
   * - C4
     - A relay window whose export writes no word keeps the count at 0, so
       its walk waits for the done and gains nothing.
     - low
     - The count is set to the window's words at the pulse for such a window.
     - none yet (proposal not built)
   * - C5
     - The gain was given as the uncommitted words of each switch. The trace
       also hides the done-to-fetch pipeline and the walk's own time under
       the sweep.
     - low
     - The note gives about 270 to 300 cycles on ``cols2048_one`` and about
       160 per switch at full size with one context.
     - none yet (proposal not built, the figure is to be measured by
       ``make perf-one``)

Deadline from the last round's tlast
------------------------------------

The proposed change counts a window's deadline from the cycle in which the
syndrome port accepts the ``tlast`` beat of the window's last round, instead
of from the take in the job builder. The stamp travels in the parser's event
queue and is written with the schedule ID into the job information RAM at the
round's commit. The review worked the cases below before any RTL was written.
Cases D1, D3, D4 and D7 to D9 showed no fault and have no row. The last read
of a window names its own last round, and a dropped, aborted or reset round
never reaches a window's slot. The info RAM is read at least four cycles
after its write, and a slot is reused only after the window's prior
generation. The carry rule and the sum from registers are unchanged, and no
counter, checker or proof depends on the deadline's origin. The change was
built after the review (commit 4fca166).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D2
     - Every window flagged aborted holds all of its rounds, so the proposed
       text about a window that has no last round does not apply. A window
       flagged aborted at the take must still skip the info reads, because
       the abort empties the ring and a new experiment can reuse its slots.
       A window aborted during the reads gets its real stamp, so an aborted
       window's deadline depends on a race the ports do not show.
     - medium
     - The specification says that a window already flagged aborted when its
       sequence number is assigned counts from that cycle. Such a window
       never reads the info RAM. The unit testbench accepts either of the
       two values it computes for an aborted job.
     - ``tb_ingest`` (aborted jobs, either value in the window of the race)
   * - D5
     - A stamp registered from the packet state, or taken a cycle after the
       beat, is one cycle late and breaks every exact tie.
     - low
     - The event is stamped with the cycle count in the cycle of the clean
       ``tlast`` beat. The unit testbench checks that the deadline equals
       the last round's accept cycle plus ``BUDGET`` exactly.
     - ``tb_ingest`` (every deadline exact)
   * - D6
     - A truncated last window formed by a bad packet long after its last
       clean round, or a window held in the ingest while the structural
       update is held, can be more than 2^31 cycles old. It then compares
       as later than fresh windows of other contexts until its own ring
       fills and the stream stops. The old rule has the same limit in the
       scheduler's queue.
     - low
     - The specification states that the order holds while a waiting
       window's age plus the difference of budgets stays below 2^31 cycles,
       and the limit is listed in the known issues. No RTL change.
     - specification (Scheduling) and the known issues
   * - D10
     - The unit testbench expects the deadline from the take, and
       ``top_deadline`` and ``top_deadline_order`` bracket it by the ``SEQ``
       reads around the take. With the stamp taken earlier the lower bracket
       no longer holds, so these checks fail or pass by chance.
     - high
     - The checks change with the RTL and become exact. Each window's stamp
       comes from the testbench's own monitor of the syndrome port handshake,
       and the top-level testbench note is updated.
     - ``tb_ingest``, ``top_deadline``, ``top_deadline_order``, ``top_deadline_order_2``
   * - D11
     - No test builds equal deadlines in two contexts.
     - low
     - A top test holds admission, records the accept cycle of context A's
       last ``tlast`` and offers context B's last beat exactly
       ``BUDGET_A - BUDGET_B`` cycles later. It fails when ``tready`` is low
       in that cycle, and checks that the lower context's result leaves
       first. The known issue on ties closes only once it passes.
     - ``top_deadline_tie``
   * - D12
     - The job information RAM grows from 1,024 x 8 to 1,024 x 40. It still
       takes eight 128 x 64 register files, but the figures of the Macro
       mapping table change (90,112 to 122,880 bits, 61% to 83% used), and
       with one context the array moves from flops to a macro.
     - low
     - The table is updated from the next synthesis run, and synthesis,
       layout, equivalence and gate level are run again on the widened RAM.
     - ``make synth-ingest``, ``make synth-test``, ``make pnr-ingest``, ``make eqcheck-pnr-ingest`` (commit 0e477c0)
   * - D13
     - The proposed text takes ``BUDGET`` as it stands when the window is
       formed, although it cannot change while the context is enabled. The
       architecture note still stamps the deadline at the take.
     - low
     - The specification says "plus the context's ``BUDGET``", and the
       notes on the ingest and the scheduler describe the new stamp. The
       table bank is still latched when the sequence number is assigned.
     - specification (Scheduling) and the architecture note (``lbv_ingest``, ``lbv_sched``)

Slot values registered in the schedule path
-------------------------------------------

The change registers the slot values inside the prior generator's schedule
path, which adds a stage to the merge pipeline (see the architecture note,
``lbv_prior_gen``). The review worked the cases below before any RTL was
written. Six cases showed no fault and have no row: a fill that meets a table
bus write, a bank swap at a window boundary, a bad schedule, PWL or heating
word, an abort or a reset during a fill or the drain, schedule changes with
the fill skip, and the half selects, done and counters. The scratch is still
read in stage 1, every report keeps its cycle, and a bad slot in a job's last
group still reaches ``parity_seen_q`` four cycles before the done.
``tb_prior_gen`` also reads a bad slot only in a window's last group. The
change was built after the review (commit 8b52e1c).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The proposal dropped the input budget of ``rd_slot`` with that of the
       slot value outputs, as if both ends of the slot path were registers.
       The slot numbers still come straight from the mechanism RAM (218 ps
       clock to output), through the scratch select into the new registers
       in the same cycle. At the default third of the cycle the path would
       lose 483 ps, three times the layout's miss, and at the 150 ps of a
       register input it would be timed too early. The mechanism RAM is in
       no layout, so the schedule path alone is the only layout that times
       this path.
     - medium
     - The constraints keep ``rd_slot`` at 250 ps and drop only the 200 ps
       budget of ``rd_idle_*`` and ``rd_transport_*``, which leave
       flops. The architecture note says that the path still starts at the
       mechanism RAM.
     - ``make synth`` at full size (commit c830c22, no failing endpoint, so
       the path from the mechanism RAM into the new registers meets), and
       ``make pnr-prior_gen_sched`` with ``rd_slot`` at 250 ps and a minimum
       of 200 ps (commit 10c45f7), which meets WC setup with +27.2 ps on
       that path.

Ordered-statistics post-processor
---------------------------------

One reviewer who had no part in the plan read the requirements, the plan and
the engine's microarchitecture and worked cases through the post-processor
before its RTL was written (rows OR1 to OR5). A second reviewer read the
specification, the engine contract and the RTL being written, and traced
cases by hand without simulating them (rows R1 to R3). The cases of the second
review that showed no fault were a row of two records whose mark depends on
its residual, a column read by consecutive groups of a pass, slots that no
record names, a last relay leg with an iteration limit of 0 or 1, the next
window's start during the post-processor, a mark pass with no residual row,
both limits in the second system, the flip write against the export sweep's
first read, an abort, a structural update or a reset while it runs, the
counters during passes, the row order of the row former and ``OSD`` sampled
at decode start.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - OR1
     - Growth decided in one index walk (generation 0 numbered up,
       generation 1 down). Once the counters meet and growth is dropped, a
       later generation-0 slot takes an index already written into a
       generation-1 word, and unnumbered generation-1 words still hold a
       reliability that the gather reads as an index. A satisfied row that
       reads such a word is left out of the system, and the flip breaks it
       while the window is reported converged.
     - critical
     - Growth is lazy: mark, walk generation 0, gather, small solve, and only
       an inconsistent small system runs the grow pass, a walk that numbers
       generation 1 from the next free index, a second gather and the full
       solve. Indices are never reused.
     - ``top_osd_directed`` (growth that solves and growth past the column
       limit); every converged window's committed rows are checked for
       H e = s by the testbench
   * - OR2
     - Gathered rows leave the CNPs at up to 16 a cycle into FIFOs drained one
       a cycle, in a pipeline that cannot stall. Eight records of short rows
       deliver 128 rows in 8 cycles, a second burst overflows, and a lost row
       is left out of the system.
     - high
     - Rows are written into the matrix as they arrive, at consecutive slots
       from a prefix count of the valid ports. Rows past 256 are counted and
       the window gives up with ``osd_overflow``.
     - unit ``osd`` (16 rows in a cycle, bursts to 256, 257, 272 and 320
       rows), ``top_osd_rows`` (row limit passed)
   * - OR3
     - The grow pass ran on every window, although growth fits only for
       one-row clusters at the team's row weights, and the cycle estimate
       left out the small solve, the drains and the gather tail.
     - medium
     - Lazy growth (as OR1). The budget is about 3,000 cycles a window
       without growth and 6,000 with it at full size.
     - cycles per window measured by ``top_osd_directed_nogrow`` and
       ``top_osd_directed`` (README, Measured results), and one window past
       the column limit in ``make perf-full PERF_ARGS=+osd=3``
   * - OR4
     - A mark bit per posterior slot adds 20,480 flops and widens both Benes
       networks and the VNU stages.
     - medium
     - The iteration tag is the mark and the hard decision stays in the sign
       bit, so the export sweep is unchanged. The next load sweep rewrites
       every word.
     - ``top_osd_bb72_off``, ``top_osd_hp_off`` and ``top_osd_directed``
       (post-processed windows followed at once by windows of the same
       context and of the other, required by ``+osd_pairs``)
   * - OR5
     - Passes with the memory term rewrite marked words read with a stale
       tag, passes counted in ``EDGES`` and ``ITERATIONS`` inflate the
       utilization, and a mark pass with no residual row has no outcome.
     - medium
     - Passes run as first iterations with no memory term and the syndrome
       from the window's detector vector, and count only in
       ``OSD_CYCLES``. A mark pass with no residual row reports the window
       converged with ``osd`` and no flip.
     - ``top_osd_bb72_relay`` and ``top_osd_hp_relay`` (relay legs with
       nonzero leg-0 gamma before the post-processor, counters checked
       against the reference model), the model's self-test (no residual
       row)
   * - R1
     - A last relay leg with an iteration limit of 0 arms the engine
       checker's leg-gap check at its restart sweep. The tag clear is no
       sweep start, so the mark pass's first issue is timed as a leg start
       and the assertion fires on a correct design.
     - medium
     - The check skips pass records.
     - ``top_spec_osd_leg_zero`` and ``top_spec_osd_leg_zero_110`` (a last
       relay leg with a limit of 0 before the post-processor)
   * - R2
     - A graph record corrupted after the last leg breaks a group rule as
       read. The pass stops before that group, the control took the pass as
       complete, and a consistent solve of a partial system reports the
       window converged with H e different from the syndrome.
     - medium
     - The specification and the control end the post-processor with
       ``osd_failed`` and flag the window ``graph_error``.
     - ``tb_engine`` (a record rewritten in the pool after the last leg,
       and a record given bad parity that only a pass reads)
   * - R3
     - ``DECODE_CYCLES`` counted "sweeps and issue" while the post-processor
       section left its sweeps and passes out of it.
     - low
     - The register row says that the post-processor's cycles count in
       ``OSD_CYCLES`` only.
     - the engine checker's ``osd_cycle`` assertion

Prior generator's table reads
-----------------------------

The specification was brought to the block where the prior generator reads
fewer schedule words than it said: a round whose template has no words reads
none, and a window whose blocks pass the build's column slot words reads only
up to the prior buffer. One reviewer read the requirements and the new text
(Tables) and worked cases through it. Cases that showed no fault and have no
row: a one-round window with an empty template, an empty round 0 before a
window that fits, the first round past the buffer, round 0 alone past the
buffer, a bad word in a skipped schedule, a schedule change at an empty round,
the count in ``TBL_ERR`` and the order of first errors.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A bad mechanism list word in block 0 of a window past the buffer.
       The text did not say whether the prior generator reads it.
     - medium
     - The text says that the prior generator writes words 0 to SW-1 and
       reads only their mechanism list entries.
     - ``tb_prior_gen`` (the window past the buffer and its lookahead cases)
   * - T2
     - A bad slot of round 0 used by a mechanism of block 0 of a window past
       the buffer. The window's ``parity_error`` flag had no defined value.
     - medium
     - The flag is set by those entries and the slots their mechanisms use,
       as the block does.
     - ``tb_prior_gen`` (its done parity), ``top_prior_skip_control``
   * - T3
     - Round 0 without words in a window past the buffer. The rule that
       reads round 0 always met the rule that reads no empty round.
     - medium
     - Only a round that has words is read, when j is 0 or ``base[j-1]`` is
       below SW.
     - ``tb_prior_gen`` (fill counts with a template of no words)
   * - T4
     - A bad directory entry of an empty round's schedule. "Its schedule is
       not read" left the directory entry open.
     - low
     - None of the words is read for such a round, its directory entry
       included.
     - ``tb_prior_gen`` (lookahead case shape 0), ``top_prior_skip_empty``
   * - T5
     - The reference model read every round's schedule and nothing for a
       window flagged before decode, against both rules.
     - medium
     - The model follows the text.
     - ``top_prior_skip_empty``, ``top_prior_skip_over``,
       ``top_prior_skip_control`` and their builds 101 and 000
   * - T6
     - An abort during a window's prior generation had no stated outcome for
       the reads after it.
     - low
     - An abort never cuts a prior generation short, so the window makes
       every read.
     - none
   * - T7
     - ``IRQ_STATUS.graph_error`` was set "when the engine stops such a
       window", which a window flagged before decode never is.
     - low
     - The bit is set when a window is flagged ``graph_error``, before decode
       or by the engine.
     - ``top_spec_graph_words``, ``top_spec_graph_pool`` (the model sets the
       bit for undecoded windows)
   * - T8
     - Rounds (A, SW words), (no words), (B, 1 word). A lookahead that
       counted fills rather than rounds would read B past the bound.
     - low
     - The bound is in rounds. Empty rounds and rounds that repeat the
       schedule before do not widen it.
     - ``tb_prior_gen`` (lookahead cases shapes 0 to 2, a bad directory
       entry on B)

Check-state capacity
--------------------

A window whose rounds need more check-state words than a processor holds was
found flagged before decode, where the specification stopped decode before the
first group that used such a word. The specification was brought to the
block. One reviewer worked cases through the new text (Graph errors): the sum
exactly at the capacity and one past it, a template with ``cs_words`` of 0 and
rows, a window of one round, relay legs and the post-processor on such a
window, an abort and its result header.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - A one-round window with ``cs_words`` of 65 against a capacity of 64.
       The reference model decoded it.
     - high
     - The model flags the window before decode when the sum exceeds the
       capacity.
     - ``top_spec_graph_cs``, ``top_spec_graph_cs_000``
   * - K2
     - The capacity of a processor and of the record pool could not be read
       from the text, and differ between the default and the test builds.
     - high
     - The text gives 512 check-state words and 768 records at full size,
       and names the parameters that test builds scale.
     - specification (Graph errors)
   * - K3
     - ``IRQ_STATUS.graph_error`` had no defined value for a window flagged
       before decode.
     - medium
     - As T7.
     - as T7
   * - K4
     - A window flagged before decode whose blocks fit, with a bad
       mechanism entry. Whether its priors are read was open.
     - medium
     - Its priors are generated as if it were decoded, with the same reads
       and ``parity_error`` flag, and the engine and the commit read none of
       its words.
     - none at the top level
   * - K5
     - Two rounds of 8 ``cs_words`` and a round-0 row at slot 10, capacity
       64. The text read as if such a record were always flagged.
     - low
     - Such a record is flagged only when ``cs_base[j] + slot`` reaches the
       capacity, and a smaller slot shares a word of a later round.
     - specification (Graph errors)

Slot numbers registered in the mechanism path
---------------------------------------------

With the unit ports timed against the clock tree, the slot numbers of the
prior generator no longer reach the schedule path's scratch select in the
cycle of the mechanism RAM's read. The proposal registers them at the end of
the mechanism path's stage 1, so that the schedule path selects from a
register in the next stage, and the merge pipeline grows from seven to eight
stages. One reviewer worked cases through the proposal and the RTL built
from it: the half swap at a round's last group, a repeated schedule, a
schedule and a mechanism parity error in one group, an abort or a reset
between the new register and its use, the last word and the prior buffer's
half swap, and throughput. ``FIRST_PRIOR`` grows from 156 to 157 cycles and
``make perf`` keeps 0, 0 and 0.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The proposal rested on the schedule path's +27.2 ps, measured with
       its inputs launched at the ideal edge. Launched after the tree's
       latency, the register pair's 250 ps leaves the 256:1 scratch select
       short of the cycle.
     - high
     - The schedule path registers the slot numbers, the half and the read
       enable itself and selects from those flops, at the same stage count.
       The slot numbers leave the mechanism path from the RAM's read data
       again, and the enable, half and slot numbers share one pair budget of
       900 ps, because the schedule path takes all three straight into
       flops.
     - ``make pnr-prior_gen_sched`` (WC setup +220.7 ps) and ``make
       pnr-prior_gen_mech`` (+74.9 ps) at commit 0ebd921, ``tb_prior_gen``,
       ``top_prior_slot_spread``
   * - L2
     - Round R-1 issues its last group at t and the fill of round R+1 into
       the same half starts at t+1. The read, now at t+2, meets the fill's
       first busy cycle, and the checker's rule that the filled half is
       never read fires, although the fill's first write lands at t+8.
     - low
     - The rule starts at the fill's second cycle.
     - ``tb_prior_gen``
   * - L3
     - The synthesis note, the known issues and the README still gave the
       slot numbers from the mechanism RAM, 250 and 200 ps budgets, the
       +27.2 ps and ``FIRST_PRIOR`` 156.
     - low
     - The documents were brought to the change.
     - none (documents)

Slot numbers captured in the schedule path, and the ring's carry choice
------------------------------------------------------------------------

One reviewer worked cases through two changes after their RTL was built: the
fix of row L1, and the ingest ring's choice between a waiting carry and a
new round made on the loader's read of the cycle before, with the ingest
checker's rule for the aborted flag of an offered job. For the first, the
half swap at a round's last group, a repeated schedule, a round with no
words, a job start right after a job end, a reset between the new registers
and the select, and a parity report in the same group showed no fault, and
the budgets of the two port pairs fit the cycle with 50 ps and 95 ps to
spare. The scheduler reads the aborted flag only at the take.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Load A's last read is at cycle L and load B is already offered. At
       L+1 the loader read of the cycle before lets a round pass the waiting
       carry, B's first read comes at L+5, and from L+6 every cycle has a
       read in the cycle before, so rounds pass back to back and the carry
       waits for the whole of load B. A read every other cycle starves it
       for good.
     - medium
     - A flag records that an event has passed the waiting carry, and the
       carry then takes the first cycle with no loader read, so at most one
       round, truncation or abort passes it. The checker asserts that bound.
     - ``tb_ingest``, the ingest checker
   * - N2
     - A job is offered and not taken at cycle n while its context is
       aborted, and is taken at n+1 with its aborted flag still clear. The
       checker's rules that the flag may rise only on an abort and never
       falls both pass, and the scheduler, which looks at the abort only in
       the cycle of the take, loses it.
     - medium
     - The checker requires the flag of a job still offered to equal its
       value, or the abort of its context, in the cycle before.
     - ``tb_ingest``, the ingest checker

Same-cycle order of a round beat and a closing write
----------------------------------------------------

The specification was changed so that a round beat taken in the cycle of a
write that closes its context goes before the write, which lets a round whose
``tlast`` meets a ``CMD.abort`` complete and form its window, which is then
aborted. Before the change only a header went first, and the block, which
sees the abort a cycle after the port takes the write, kept such a round
while the model dropped it (``top_abort_held_offer``). One reviewer who had
no part in the change worked cases through it at the ports: a header, a
``tlast`` that completes a window and one that does not, a middle beat, a bad
packet's ``tlast``, an abort of another context and a ``tlast`` at the write
that clears enable followed by enable set again. The core rule held, and the
testbench order follows it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A ``tlast`` meets a ``CFG0`` write that clears enable, and a first
       round of the context comes four cycles later. The paragraph ended
       with the round port held low and the next first round opening an
       experiment, which contradicts the rule that a round of a disabled
       context is a bad packet.
     - medium
     - The hold is stated for ``CMD.abort``, and after enable is cleared a
       round of the context is a bad packet until enable is set again.
     - specification (Host abort)
   * - A2
     - A ``CFG0`` write to a context that is already disabled reads as a
       write that closes it.
     - low
     - The specification names a write that clears a set enable. The
       testbench still orders a beat before any ``CFG0`` write with enable
       clear, which gives the same outcome for a disabled context.
     - specification (Host abort)
   * - A3
     - The pair check of ``top_abort_held_offer_two`` compared two counts
       of the same interval, so a register block that took 40 cycles per
       write would pass.
     - low
     - The second write must be taken within three edges of the first, a
       write, its response and the next write.
     - ``top_abort_held_offer_two``
   * - A4
     - Nothing required a placement with the ``tlast`` at the abort's edge.
     - low
     - The test fails when no placement with admission held takes the
       ``tlast`` at the abort's edge. No test places a ``tlast`` at a write
       that clears enable, and the round port's hold is checked only after
       ``CMD.abort``.
     - ``top_abort_held_offer``
   * - A5
     - A round cut by the abort whose length is wrong counts as a bad packet
       in the block and the model, while the specification said such a
       round never counts.
     - low
     - The specification says the round counts only for a fault of its own.
     - specification (Host abort)

Windows that wait for a carry
-----------------------------

Commit 4045843 rewrote the sentence of the specification (Windows) that says
which windows wait for a carry, as a change of wording only. One reviewer who
had no part in the change read the whole of Windows, the rounds and experiment
rules before it, Scheduling, Carries and Host abort, the architecture note on
the window life, the decode start ahead of the detector load, ``lbv_ingest``
and ``lbv_sched``, the carry wait in ``lbv_ingest_window``, the reference
model's window formation and result check, and the test plan's Windows,
Scheduling and Carries rows with the tests they name. The rule did not change.
Only a window that does not end its experiment returns a carry, so only a
window after the first of its experiment can wait for one. The ingest clears
its wait at an experiment switch, and the model restarts its carry chain at a
window that starts at round 0. ``top_stale_carry``, which the test plan also
names for this rule, checks the experiment tag of a carry rather than the wait.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - The old text, "a window of an experiment after the first", also reads
       as any window of the second or a later experiment. Read that way, the
       first experiment after reset would never wait for its carries, and the
       first window of every later experiment would wait for the last window
       before it, which sends no carry, so the context would hang. Carries
       and the architecture note rule this reading out, and neither the block
       nor the model follows it.
     - low
     - The new text names every window after the first of its experiment,
       which is the rule the architecture note, the block and the model
       already follow. No RTL or model change.
     - ``top_decode_hold`` (``DECODE_CYCLES`` stays put while a later window
       waits for its carry), ``top_abort_carry`` (window 2 waits for window
       1's carry, and the experiment sent after the abort comes back normal
       although its first window follows an aborted window),
       ``top_bb72_c_eq_w`` (a second experiment after a last window)
   * - W2
     - The sentence says that such a window "is issued for decode" only once
       the carry is applied. Scheduling holds only the read of the detectors
       of its first three rounds, and the architecture note starts its priors
       and the rest of its load at once. Read as the pick or the decode start,
       the phrase is stricter than the block. The commit kept the phrase.
     - low
     - Windows now says only that such a window waits for the carry of the
       window before it, and points to Scheduling for what waits and to
       Carries for when the carry is applied, so the rule is given once. The
       sentence is the reviewer's. No RTL or model change.
     - ``top_decode_hold`` and ``top_abort_carry`` for the wait; the ports
       show neither the detector reads nor the carry

Check-state words of a round
----------------------------

A row whose check-state slot lay past its own template's ``cs_words`` shared a
word of a later round, and the scoreboard, which holds posterior slots only,
let that round's row read the word before the first row's write landed. We
chose to reject such graphs rather than hold check-state reads on the issue
path, and proposed the group rule of Graph errors that compares each valid
half's slot with the ``cs_words`` of its own round's template. It replaces the
rule of K5. One reviewer worked cases through the proposal: two rounds of one
word each with the first row at slot 1, a slot of ``cs_words - 1`` with the sum
exactly at the capacity, ``cs_words`` of 0, the sum past the capacity, a
breaking second record, two rows of one template on one word, a pair, a row
over two records, relay legs, post-processor passes and back-to-back windows.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A group with no valid bank entry and one row (processor 0, slot 0,
       ``cs_words`` 1), one round, iteration limit 8. Window A with the row's
       detector at 0 converges and writes the word with ``syn`` 0. In window B
       with the detector at 1 the group names no slot, so nothing holds its
       second iteration, which issues in the next cycle and reads A's ``syn``.
       B reports ``converged`` after two iterations with H e different from
       its syndrome. The first window after reset reads an unwritten word.
     - high
     - The processor takes the syndrome bit from the record in every
       iteration, as the specification (Row update) now says, so a stale read
       of a row with no edge feeds nothing. ``a_cs_read_clear`` leaves out a
       read whose record has no edge in the half's row.
     - ``tb_cnp`` (a row of no edges after one of another window, issued in
       consecutive cycles)
   * - G2
     - One round with 512 rows on processor 0, each on its own word. The
       field holds at most 511, so the last row's slot 511 was legal under
       the capacity rule and is a graph error under the new one, which the
       text did not say.
     - low
     - Graph errors says that one round uses at most 511 words per processor
       and only a window of two or more rounds can use all 512.
     - specification (Graph errors)


Abort reach, abort at a full ring and numbering at formation
-------------------------------------------------------------

Windows are now numbered when they are formed, a carry walk follows the take
cursor, every window of a context is aborted from the abort pulse on, and a
round of an aborted context passes the ring without a write. One reviewer who
had no part in the design worked the formation counters against the take
cursor's window arithmetic (final rounds, truncation with and without rounds
past the next start, W = C, rounds passed at an abort), the abort's reach for
a window taken after the pulse and for a ``tlast`` in the write cycle, the
pass at a full ring, and the bounds of the bank table (260 windows), of the
walk (12) and of the scheduler's tags. Those held. The reviewer also asked
that the rule on holding a third experiment's first round be stated at the
ports, which Measurement rounds now does.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - The abort pulse meets another update of the carry walk: a take with no
       carrier (the builder flags the job aborted, but the walk makes it a
       carrier that owes its carry), the end of the carrier's carry reaching
       the walk, or the ring taking the carry's last beat, whose end reaches
       the walk a cycle after the pulse. The walk then waits for a carry that
       no aborted window sends, or counts down from zero. Its experiment entry
       is never released, the next experiment's windows are never taken, and
       a third experiment's first round stops the shared stream.
     - hang
     - The pulse clears the walk over a take and a carry end of its own
       cycle, a window taken in the pulse cycle owes no carry, and a carry end
       that reaches the walk while the carrier owes none is dropped. The
       checker asserts that the walk stays below its depth, which a count
       down from zero breaks.
     - ``tb_ingest`` ("abort against the carry walk": the pulse in each of
       the three cycles, then two experiments whose windows must all leave),
       ``a_walk_bound``
   * - I2
     - The proposed Scheduling text, that a window flagged aborted when it is
       handed to the scheduler counts from the hand-over, does not match the
       design. A window taken while the abort flag is set is stamped at the
       take and may then wait long in the builder's offer, and a window
       aborted after its take keeps the ``tlast`` of its newest round.
     - low
     - Scheduling leaves the deadline of a window that yields an aborted
       result free, because such a window skips prior generation and decode
       and its result is not ordered against other contexts'. The
       architecture note gives the block's rule: a window flagged aborted at
       the take counts from the take.
     - ``tb_ingest`` (every deadline checked by that rule, across aborts)

Restart forward, result queue, numbering at formation and check-state slots
----------------------------------------------------------------------------

One reviewer who had no part in the design read the README, the
specification, the architecture note and this review, but no RTL, and worked
cases through four changes: the restart sweep's forward to the next leg's
first read, the commit unit's queue of two result beats, windows numbered
and banked at formation with the abort reaching every window from the
closing write, and the check-state slot rule with the syndrome bit taken from
the record.

We found no fault in the restart timing. We worked the leg timing table for
windows of 1, 2, 3, 16, 18, 128 and 160 words. From 3 words up the hold ends
at or after the leg start and the first read meets at worst the write of the
last word one cycle ahead (the VNU forward) or in its own cycle (the bank
forward). Below 3 words the hold has ended before the leg start, and the
fetch of the next leg alone keeps the first read past every write. A first
group of two records, a next leg with an iteration limit of 0, and the
memory values, which a leg reads only from its second iteration, showed no
fault either, and the bound of ``LatPipe`` + max(words, 18) holds where the
fetch sets the gap.

The leg gap fits the utilization target. At the full-size record density
(1,024 records and 127,000 edges an iteration, 1,016 cycles on
``full_size``) a restarted leg that converges in its first iteration keeps
85.3% of the edge slots over the leg and its 147-cycle gap at 128 words. At
160 words, with the iteration grown in proportion to the words, it keeps
85.6% over a 179-cycle gap. A leg of two iterations keeps 91.1%. A window of
five iterations in leg 0 followed by four one-iteration legs comes to about
88% with its sweeps, against 90.3% on ``full_size`` without the relay, so
only windows whose every leg runs a single iteration approach the target.

In the abort and numbering change we worked the pulse at the pick, at the
builder's take, during an offer without its handshake and at the handshake.
We also worked a swap and an abort of the same context in one cycle (the
window formed in that cycle keeps the old bank, and windows that the pass
forms later take the new one, as Table banks asks), an enable clear followed
at once by enable set, and the carry's reach for W of 1 and 2 and for C of 1
and 2. A carry reaches only rounds 0 to 2 of the next window, because
``delta`` is at most 3 and j at most C - 1. We also checked the distance of
a queue head from the window that the ingest reports, which stays within one
before and two after. None of these showed a fault beyond rows I1 and I2.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - Release notes say that the commits after the sign-off commit 73dbc61
       leave its RTL, constraints and layout settings as they are. Seven
       later commits change the block's own units (the ingest's window unit,
       parser, ring and job builder, the scheduler, the commit unit, the
       check-node processor, the graph store, the VNU and its sweep and the
       engine control), and four change ``syn/lbv.sdc``. The synthesis, layout, equivalence and
       gate-level figures, and the CI run and coverage figures of
       Measured results, therefore do not describe the block as it stands.
     - medium
     - The sign-off runs were repeated on the release's sources, and each
       row of Measured results names the commit of its latest run. A unit
       layout of an earlier commit stands only where the unit's RTL and port
       constraints have not changed since.
     - ``make synth``, ``make synth-test``, ``make pnr-<unit>``, ``make
       eqcheck-pnr-<unit>`` and ``make gatesim``, at the commits that the
       synthesis note gives
   * - V2
     - The architecture note does not describe the commit unit's queue of
       two result beats. ``lbv_commit`` still says that every output leaves
       a register and that ``cmt_sch_done`` follows the last result beat,
       without saying whether that is the beat written into the queue or
       the beat taken at the port. With ``m_axis_res_tready`` low and a
       window's last two beats in the queue, the bank release (Table banks:
       held until the last beat is sent), ``RESULTS`` (packets sent) and the
       structural grant each depend on that choice. A result of two beats
       (``CTRL.corr_out`` clear, or an aborted window) fits in the queue
       whole, so the note must also say whether the unit may take the next
       window and send its carry while the port holds that packet. Carries
       says that a held ``m_axis_res`` holds the carries of later windows.
     - low
     - The note now gives the queue and says that ``cmt_sch_done``, and so
       the next window's walk and its carry, wait for the last beat taken at
       the port. The queue bounds are the checker's.
     - ``top_bank_release``, which we ran on these sources and which
       passes, so the bank release keys on the beat taken at the port for a
       packet with correction beats. No test that we read holds a packet of
       two beats and checks the carry behind it
   * - V3
     - A row of 17 to 32 edges on processor 0 whose first record names
       detector 3 and whose second names detector 7, with D[3] = 1 and
       D[7] = 0. Each record carries its own detector index, and the
       processor now takes the syndrome bit from the record in every
       iteration. Row update says only that the bit comes from the
       detector vector, and Graph errors lists two records that name
       different check-state words as undefined but not two records that
       name different detectors. The text gives this row no defined result.
     - low
     - Graph errors lists two records of a row that name different detectors
       among the compiler rules without a defined result.
     - none

Schedule path's registered table bus
------------------------------------

The schedule path registers the table bus on entry, so the schedule tables,
the schedule directory and the PWL and heating tables of both banks take each
write one cycle after the mechanism path, the record pool, the commit unit and
the VNU, and the fill's wait on a schedule write keys on the registered write
(see the microarchitecture note, ``lbv_prior_gen``). One reviewer who had no
part in the change read the interface specification, the microarchitecture
note and this review, but no RTL, and ran nothing. We found no fault. We
worked a context enabled while a load runs into its selected bank, with the
fill reading the entry that the load writes in the cycle before its bus write,
in the same cycle and in the cycle after. The first two read the old word,
because the schedule RAM has not yet taken the new one, and the third waits
in the cycle in which the RAM takes it and then reads the word written, as
Table banks asks. The specification ties none of these cycles to a port. We
also worked a window whose prior generation starts in the cycle after the
load's last bus write (its first schedule read comes later, and a read in the
landing cycle waits), directory, PWL and heating writes into that bank, which
have no wait and are read whole with their parity from flops, a swap pushed
right behind a load (the last write lands no later than the cycle in which
the completion enters its queue, and the swap changes the selections at least
two cycles after that), a load that ends in error and the bank marked failed
(the mark follows the DMA's done as before), a bad word written and read at
once (the register takes the flipped parity at the same edge as the other
units), a structural update grant (no table behind the register is
structural), a reset in the cycle after a write (table contents are undefined
after reset and nothing reads them before a reload), and two writes to one
entry in consecutive cycles (the register keeps their order). A load writes
one table, and the mechanism lists, graph records and commit tables are
written only under the structural grant, when no window is in flight, so no
window meets one load in two units. Two loads into the leg table and a
schedule table of one bank are separated by the first one's completion and
the second one's start, far more than the cycle by which the schedule path
trails, and window writes never reach a bank in use.

Issue sequencer's leg setup
---------------------------

The sequencer builds its round masks over three registered setup cycles at
every leg start, and a phase end takes the following phase with rounds from
flops (see the microarchitecture note, Issue sequencer). One reviewer who had
no part in the change read the requirements, the proposed change, the
microarchitecture note and the interface specification, but no RTL, and ran
nothing. We worked empty phases in every position for P of 0 to 3, a leg with
one used round and with none, iteration limits of 0, 1 and 255 with the limit
reached on a wrap, the record FIFO full at a phase end, a two-record group at
a phase end, a leg start in each setup state, and relay legs of 1, 2, 4, 16,
17 and 18 words against the first-issue bound. The reviewer also asked
whether a leg with no records reports its limit as the iterations run. It
does not, and did not before the change, because such a leg ends in its
first setup pass.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A one-round window with P = 2, limit 2 and one two-record group (A
       with ``group_last`` clear, then A+1). Phase 0 follows itself, because
       phase 1 is empty. The proposal took the following phase's first record
       from the cursors, and in the cycle that fetches A+1 the round's cursor
       still names A+1. The next fetch would be A+1 as a group start, and A in
       iteration 1 would never be fetched, with no error flagged. Two
       one-record groups in one round fail the same way.
     - critical
     - At a phase end every round of the following phase stands at its first
       record, the current round included. The following phase's first
       record and its end flag are registered per phase in ``SeqStart`` from
       the window layout, and a phase end loads them from there.
     - ``top_issue_single_round`` (one-round windows with P of 2 and 3, one
       record, two one-record groups, a two-record group and both mixes,
       limits up to 255, relay legs), ``top_issue_single_round_000`` and
       ``top_issue_single_round_leg0``, and ``top_issue_phases`` (one phase
       of two rounds with two groups and one)
   * - L2
     - The proposal counted two added cycles only for a window's single
       leg. Every leg start pays them, each post-processor pass included, and
       a relay leg whose gap the record fetch sets at full rate (11 words or
       fewer) gets a gap two cycles longer than before.
     - low
     - The microarchitecture note gives the cost per leg start and the gaps
       as measured. They stay within ``LatPipe`` + max(``words``, 18).
     - ``make perf-relay``, ``make build/unit/pass.engine``

Loader's registered template directory
--------------------------------------

The graph store's loader registers the template directory on entry, so it
sees every directory write one cycle after the other units (see the
microarchitecture note, ``lbv_graph_store``). One reviewer who had no part in
the change read the requirements, the interface specification and the
microarchitecture note, but no RTL, and ran nothing. We found no fault. The
directory is structural, so it is written only while the structural update
is granted, and the grant waits until the loader holds no job, so no walk
runs during a write. We worked a ``TBL_DATA`` write of an entry's last word
followed at once by the write that clears ``CTRL.struct_update`` (the copy
holds the entry at least one cycle before the earliest walk), a DMA load
whose last beat writes the entry while the request was cleared during the
load (at least two cycles to spare), a structural load that starts after the
clear (refused), writes refused outside the grant, two entries ending in one
beat, a load ending in error, a reset in the cycle after a write, and the
other readers of the directory, which see no write during a window's life and
so agree with the loader for every window.

VNU leg table's registered table bus
------------------------------------

The VNU's leg table registers the table bus on entry, as the schedule path
does, so its writes land one cycle after those of the record pool and the
commit unit. One reviewer who had no part in the change read the interface
specification, the microarchitecture note and the review of the schedule
path's registered table bus, but no RTL, and ran nothing. We found no fault
in behaviour. We worked a load into a bank followed as closely as allowed by
a swap to that bank and the first leg of a window that reads the entry (the
entry is stored in the cycle in which the swap is checked, and the leg reads
it only after the window's prior generation and decode start), a
``TBL_DATA`` write of an entry's last word and its earliest use, a bad word
written and read at once (possible only for a context enabled during a load
into its selected bank, where the leg can read the old or the new entry, as
before the change, and the specification ties no cycle there), a reset in
the cycle after a write, two writes to one entry in consecutive cycles, a
load ending in error and a write into a bank in use, which the register
block refuses before the bus. The reviewer found three statements of the
microarchitecture note that the change made untrue (the wide entries taken
straight from the bus, the schedule path as the only reader one cycle
behind, and the reset of the registered copies). They were corrected with
the change.
