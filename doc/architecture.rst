Libreville-BPD microarchitecture
================================

The block is one clock domain at 450 MHz with one synchronized reset. Windows
of up to eight contexts share one BP engine, and three windows are normally in
flight: one in prior generation, one in decode and one in commit. The
interface specification fixes the formats and the arithmetic; this note fixes
the units, the transfers between them and the pipeline timing. Every
structure named here is in ``lbv_pkg``.

.. code-block:: text

   s_axis_syn -> lbv_ingest --job--> lbv_sched --start--> lbv_prior_gen (prior halves A/B)
                    |  ring, carries        |                       |
                    |<----- ring reads -----+--load/start--> lbv_bp_engine <---+
                    |<----- carry -- lbv_commit <--start--      |  graph store, scoreboard,
                                        |                       |  banks, Benes, 8 CNPs,
                    m_axis_res <--------+<--- lbv_sol_store <---+  VNU, convergence
   s_axil -> lbv_regs --table bus, configuration--> every unit

Conventions
-----------

- Valid/ready transfers move on a cycle with both high; valid never waits for
  ready and its payload holds until taken.
- Pulses are one cycle wide.
- Ports are named ``source_destination_meaning`` with the unit short names
  ``ing``, ``sch``, ``pg``, ``eng``, ``gs``, ``sb``, ``cnp``, ``vnu``, ``conv``,
  ``pm``, ``sol``, ``cmt``, ``regs``, ``dq`` (descriptor queue), ``dma``,
  ``top``, inside the engine ``ctl``, ``pipe`` (delay line), ``rpt``
  (reports), ``rdn`` and ``wnb`` (read and write networks), and inside the
  prior generator ``mech`` (mechanism path), ``sched`` (schedule path),
  ``lane`` and ``buffer`` (prior buffer).
- Every unit takes ``clk`` and the synchronized ``rst_n``.
- Table owners watch ``regs_all_tbl_valid`` with ``regs_all_tbl`` (``tbl_wr_t``)
  and take the writes whose ``table_id`` is theirs. Each stores the parity
  bit beside each 32-bit word and checks it on every read (see Table writes).

Window life
-----------

The ingest numbers a window once its rounds are in the ring, and passes it
to the scheduler as a job. A job is passed on whether or not the carries of
the windows before it have been applied, and only its detector reads wait
for them. The scheduler picks the
next job and starts its prior generation into the free prior half during the
current decode, and the detector load into the free detector buffer at the
same time. When the priors are done and the load is taken, the scheduler
offers the decode start with a free solution buffer, and the engine takes it
once the load's layout is done. The engine holds the window's first leg until
its detectors are read, which for a job formed ahead of its carry waits for
the carry (see Decode start ahead of the detector load). The engine's sweep exports the
previous window's hard decisions and loads the new window's priors in one
pass, runs the legs, and reports a decode summary. The scheduler then hands the job, the summary
and the solution buffer to the commit unit, which sends the carry to the
ingest and the result packet out, then releases the buffer. After a window's
detectors are loaded the scheduler tells the ingest up to which ring beat
the context's rounds can be freed. The ingest applies a free in the cycle after
it arrives.

Inside the ingest, the ring writer passes each committed round, truncation and
abort to the window bookkeeping a cycle after it takes effect in the ring, and
does the same for a round of an aborted context that it drops unwritten. A
waiting carry is held back for that cycle, so that its window lookup sees the
event, and for one more cycle after an event of its own context, while its
registered lookup catches up (see lbv_ingest). No new round starts in its
place.

A job flagged ``aborted`` passes every stage as a no-op, so a context's results
stay in order. The scheduler flags a job aborted when the abort comes after
the ingest has handed the job over and before its decode started, and the
ingest flags every job of the context that it hands over from the abort on.

Decode start ahead of the detector load
---------------------------------------

The detector load has two parts: the layout walk, which needs only the job,
and the detector fill, which reads the ring. The scheduler offers the decode
start once the priors are done and the load is taken, and the engine takes it
once the walk has registered the layout of the buffer. A window to be decoded
then waits after its prior sweep, before its first leg starts, until its fill
is done. With one context this lets the export sweep of a window also load
the priors of the next one, and drops the load-only sweep from every window
switch.

A carry reaches only rounds 0 to 2 of the window it is aimed at (the ingest's
carry lookup drops every other offset), and every round of a formed window is
already in the ring. The fill therefore reads the beats of rounds 3 and up
(the tail) first, and the beats of rounds 0 to 2 (the head) once the carry is
applied. A load that owes no carry reads both parts without a pause.

.. list-table::
   :header-rows: 1

   * - Signal
     - Source
     - Meaning
   * - ``sch_eng_load_hold``
     - scheduler
     - the head of the load in the loader waits for its carry
   * - ``sch_eng_load_cancel``
     - scheduler
     - the load in the loader is cancelled and reads no further beat
   * - ``gs_eng_laid``, ``gs_eng_filled``, ``gs_eng_cancelled``
     - loader
     - per buffer: layout registered, fill ended, fill ended cancelled; a
       take clears the three bits of its buffer
   * - ``gs_eng_load_owed``
     - loader
     - the load in the loader has seen its hold, for the idle events

Scheduler:

- The load is offered as soon as the job is in preparation. The scheduler
  keeps a record of the loader's job (context, sequence tag, cancel, whether
  its decode has started and its solution slot) from the take until the next
  take, because the job in preparation moves on at the decode start.
- ``sch_eng_load_hold`` is high while the loader holds a job that is not
  cancelled, its context's ``ing_sch_carry_wait`` is set and
  ``ing_sch_carry_seq`` names it.
- A load is cancelled at its take when its job is flagged aborted in
  preparation, and later by any abort of its context until
  ``eng_sch_loaded``. A cancelled job is reported aborted: its solution slot
  takes the aborted flag at the decode start, or at the cancel when the start
  came first, and the commit start passes the slot's job on.
- The decode start of a job that skips its load (aborted at the pop) waits
  for its ring free. Otherwise the start waits only for the take of the load.
- The commit start of a window waits while the loader still holds its job.
  A window with a layout error does not wait for its fill, so its done can
  come first, and an abort during the rest of the fill must still mark it
  aborted.
- ``eng_sch_loaded`` frees the ring of the loader's job from its record. A
  skipped job's free yields to it and waits while the loader holds a job of
  the same context, so a context's frees stay in order and none is lost.
- The structural grant also waits until the loader holds no job.

Engine:

- The walk runs on the take and registers the buffer's words, rows and
  layout error as it ends, when it sets ``laid``. The fill writes each beat
  at the position that the read sequence gives, because read data returns in
  request order. A cancelled fill issues no further read, waits for the reads
  in flight and ends with ``eng_sch_loaded``.
- ``sch_eng_start_ready`` also needs ``laid`` of the start's buffer, unless
  the job is flagged aborted.
- After the sweep that loads its priors, a window to be decoded waits in its
  own controller state until its buffer is filled. The relay's window start,
  the iteration reset and the leg start follow the wait. A window whose
  buffer ends cancelled is not decoded and goes to the export state as an
  aborted window does, exporting nothing. The leg start is held rather than
  the first issue, so that a cancelled window never starts a leg, at the cost
  of the leg's first fetch per switch.
- Windows flagged aborted or with a layout error do not wait for their fill.

The loader's buffer of the window in decode is never taken by another load,
because the next load can be taken only after this window's fill has ended,
and the load after that goes into the other buffer.

Idle events
~~~~~~~~~~~

While a started window waits for its fill the engine raises the idle event
itself: ``IDLE_CARRY`` when the load has seen its hold, ``IDLE_INGEST``
otherwise. ``decode_cycle`` is low in those cycles. The scheduler's events
count only while no decode start is outstanding, and key on the job in
preparation as before, with two changes. A job waits for its carry whether or
not its load is taken, and ``IDLE_INGEST`` counts while the load is not yet
taken or the start is offered and not taken (the walk not yet done). The two
sources never count in the same cycle.

With one context every wait after the export sweep has the load owing a
carry, so ``IDLE_PRIOR`` and ``IDLE_INGEST`` read zero in ``make perf-one``,
while ``IDLE_CARRY`` also counts the head fill after the carry.

Hazards
~~~~~~~

- An abort while the head is held clears the ingest's carry wait only once
  the abort leaves the ingest's event queue, which may wait behind another
  context's round. The scheduler sees the abort first, and the cancel drops
  the hold in the cycle after the abort.
- A job aborted after its pop and before its load is taken is cancelled at
  the take, so it never holds the loader for a carry that will not come.
- A window with a layout error still lets its fill end after its carry, and
  its carry always comes, because the window before it has started.

Commit start with the export sweep
----------------------------------

This section is a proposal. It has been through one design review (rows C1
to C5 of the review table), whose fixes are folded in below, and nothing in
it is built. Where it differs from the rest of this note, the rest describes
the RTL.

With one context the engine waits after every export sweep until the carry
of the window it has just exported is applied and the head of the next
window is read. We traced ``make perf-one`` (``cols2048_one``, 16-word
windows of 4 rounds committing 2) on the sources of commit ba2e8e8. A switch
without carry bits ran as below, in cycles from the start of the export
sweep.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 3 to 18
     - the sweep writes words 0 to 15, the committed words 0 to 7 by cycle 10
   * - 19
     - the engine starts to wait (``IDLE_CARRY``) and reports the decode done
   * - 20
     - the commit unit takes the window
   * - 22 to 31
     - the column walk fetches the 8 committed words
   * - 37
     - the walk ends
   * - 39
     - the carry's done beat leaves the commit unit
   * - 41, 42
     - the ingest applies it, and the loader's hold drops
   * - 42 to 50
     - the loader reads the 6 head beats and the buffer is filled
   * - 51, 60
     - leg start and first issue

That switch counted 31 idle cycles. The 15 switches with a carry counted 589
in all (30 to 54 each). Each boundary toggle of the walk added about 1.5
cycles, and each carry beat with bits 2 cycles. The commit unit waits 10
cycles for words it never reads, because it is started by the decode done,
which comes at the end of the sweep.

We therefore propose to start the commit when the export sweep starts. The
summary of a window is final by then: the legs, iterations, convergence and
weight are set at the leg end and in the export state, and parity events in
the sweep are not counted for the window being exported. The column walk
reads only the words of the committed rounds, which are the window's first
words and the first ones the sweep writes, so its fetches can trail the
sweep's writes.

New signals
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Source
     - Meaning
   * - ``eng_sch_export_valid``
     - engine
     - pulse as a window's export sweep starts, after the relay's last buffer
       swap of the window, with ``eng_sch_done_sum`` valid
   * - ``eng_cmt_export_count``
     - engine
     - words the export sweep has written to the solution store, from 0 at the
       pulse, held after the sweep until the next pulse (registered)
   * - ``sch_cmt_exported``
     - scheduler
     - the window in commit has ended its export (its decode done has arrived)

``eng_sch_done_valid`` keeps its other meanings (the sweep is over, the
engine's start is answered for the idle events) and no longer carries the
summary. A window that is not decoded (aborted, cancelled load or layout
error) raises the pulse as its export state starts, like a decoded one.

Scheduler and commit unit
~~~~~~~~~~~~~~~~~~~~~~~~~

- The scheduler offers the commit start from ``eng_sch_export_valid``
  instead of from the done, and stores the summary in the window's solution
  slot at the pulse. The solution buffer is still released by
  ``cmt_sch_done``, and the structural grant and the idle events still key on
  the done.
- ``sch_cmt_exported`` is registered from the scheduler's done and commit
  pointers. While it is low, the sweep in progress or last finished is the
  commit's own window, because the engine runs one sweep at a time and the
  next export starts only after this window's done.
- The walk fetches block word w only while ``sch_cmt_exported`` is high or w
  is below ``eng_cmt_export_count``. The fetch reaches the solution store a
  cycle after it is issued, so it never reads a word in the cycle it is
  written. Words beyond the build are not read and need no check.
- The correction vector is read after the walk, so it sees a complete export
  without a check of its own.

Fixes from the review
~~~~~~~~~~~~~~~~~~~~~

- ``sch_cmt_exported`` is registered from pointers that still name the
  window before for one cycle after a take. The scheduler therefore passes
  "done already arrived" with ``sch_cmt_start``, and the commit unit uses a
  rise of ``sch_cmt_exported`` only from the second cycle after the take.
- The commit can now end before the engine's done, so the structural grant
  also waits until every decode start has been answered by its done.
- The commit start is offered only once the loader no longer names the job
  (after ``eng_sch_loaded``), so that an abort during the head fill of a
  window stopped by a graph error still marks that window aborted.
- A relay window whose export writes no word (an earlier solution stands)
  sets the count to the window's words at the pulse.

Expected gain and cases to check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The walk of the switch above would start at about cycle 2 and end about 7
cycles after the sweep writes word 7, near cycle 17 instead of 37. That is
about 20 cycles of each switch, some 270 to 300 of the 589 on
``cols2048_one``, because the done-to-fetch pipeline and most of the walk are
hidden under the sweep. At full size with one context the gain is close to
the whole sweep, about 160 cycles per switch.
The rest of the switch, the carry transfer, its application and the head
fill, is unchanged.

The unit tests should check a commit started before, during and after the
export of its window, a walk that catches up with the sweep, an aborted
window and a window with a layout error, and a commit held by result
backpressure while the next window's export runs. The job-queue proof's
model of the done must take the export pulse.

Table writes
------------

A table-bus write carries up to four consecutive words of one load in its
lanes, one ``m_axi`` beat. Valid lanes start at lane 0, and lane k+1 holds the
word after lane k, which is word 0 of the next entry when lane k ends its
entry. Each lane has its own entry, word, last and parity fields. A register
write to ``TBL_DATA`` uses lane 0 only. Every table takes a full write in every
cycle, so the bus never stalls, and ``lbv_regs_chk`` asserts the lane rules on
the bus.

How a table takes the lanes depends on its entry size:

- One-word entries are spread over banks by the low bits of the entry, so the
  four entries of a write land in four different banks. The column commit,
  observable and boundary lists and the schedule directory are each four
  RAM banks, and the schedule table uses its 32 fill banks. The
  PWL and heating tables stay in flops, written through four ports picked by
  the low two entry bits. A read names its bank with the low address bits and
  registers them, and the data of that bank is picked after the RAM, so the
  read latency is unchanged.
- Two-word entries (mechanism lists and the template directory) can end twice
  in a write. An entry that ends in lane k takes its word 0 from lane k-1 when
  that lane holds it, and from the word 0 kept from an earlier write
  otherwise. The mechanism lists already sit in 16 lane RAMs by entry, so the
  two entries of a write never meet in a RAM.
- Wide entries (graph records of 81 words, leg entries of 33 words) are staged
  word by word and stored whole with their last word. An entry is longer than
  a write, so at most one lane ends an entry. The stored entry takes the words
  of the lanes up to the ending one straight from the bus (in the leg table,
  from its registered copy of the bus), while the lanes
  after it already stage the next entry. The leg table checks only lane 0
  against the staged position and takes a later lane as in order when the lane
  before it was in order or started the entry. It registers the table bus on
  entry, because that decode did not fit the reader's share of the bus's port
  pair at full size, so its writes land one cycle after those of the record
  pool and the commit unit.

Pipeline timing
---------------

Issue to bank write is ``LatPipe`` = 19 cycles, fixed. A record issued in
cycle t moves as follows. The first record of a group is looked up two cycles
before it issues.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
     - Unit
   * - t-2
     - group looked up against the pending bits; result registered
     - ``lbv_graph_store``, ``lbv_hazard_sb``
   * - t-1
     - group checked at the head of issue; clear from the registered lookup
     - ``lbv_graph_store``, ``lbv_hazard_sb``
   * - t
     - record and row control leave issue; pending bits set
     - ``lbv_graph_store``, ``lbv_hazard_sb``
   * - t+1
     - posterior, tag and memory value read from the banks (write forwarded)
     - ``lbv_post_mem``, ``lbv_vnu``
   * - t+3
     - memory term applied, P' and stored sign per bank
     - ``lbv_vnu``
   * - t+4
     - check-state read (R_old ready at t+6)
     - ``lbv_cnp``
   * - t+6
     - P' and stored sign on the lanes
     - ``lbv_benes`` (read)
   * - t+14
     - Q and R_new per lane, satisfied bit per row half; check-state write of
       a row's last record, so a row may be read again from t+15
     - ``lbv_cnp``
   * - t+15
     - P_new and flip per lane; convergence decides, later records killed
     - ``lbv_vnu``, ``lbv_conv``
   * - t+17
     - bank addresses out of the engine's delay line, seen by the
       scoreboard as the writes of two cycles later
     - ``lbv_bp_engine_pipe``, ``lbv_hazard_sb``
   * - t+18
     - P_new on the banks; bank addresses seen as the next cycle's writes
     - ``lbv_benes`` (write), ``lbv_hazard_sb``
   * - t+19
     - bank write; pending bits clear; a read of the same word in this cycle
       gets the new value
     - ``lbv_post_mem``, ``lbv_hazard_sb``

Only issue ever waits. A group whose reads meet a pending slot is held, and is
released in the cycle of the last such write. Groups without a hazard issue
back to back, one record per cycle. A group that reaches the head of issue
without having been in the record FIFO in the cycle before waits one extra
cycle for its lookup, which happens only when the FIFO has run dry. Fetch and
issue both move one record per cycle, so the FIFO keeps the depth it had when
issue began, and a group of two after a single record needs three records in
the FIFO. A leg's first check therefore waits until the FIFO holds three
records or fetch has ended. The bank addresses, the kill bit and the iteration
tag of each record travel in the engine's delay line
(``lbv_bp_engine_pipe``) to the write stage, so the graph RAM is read once per
record.

Units and their ports
---------------------

lbv_ingest
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``s_axis_syn_*``
     - in
     -
     - round packets
   * - ``regs_ing_cfg``
     - in
     - ``ctx_cfg_t [NumCtx]``
     - context configuration
   * - ``regs_ing_abort``
     - in
     - ``[NumCtx]`` pulse
     - host abort
   * - ``regs_ing_abort_next``
     - in
     - pulse
     - an abort pulse follows in the next cycle, so the stream is held
   * - ``regs_ing_tbl_bank``
     - in
     - ``[NumCtx]``
     - bank of the banked tables each context selects
   * - ``ing_sch_job_valid/ready``, ``ing_sch_job``
     - out
     - ``job_t``
     - formed windows
   * - ``ing_sch_carry_wait``, ``ing_sch_carry_seq``
     - out
     - ``[NumCtx]``, ``[NumCtx][SeqW]``
     - the carry of a taken window is owed, and the sequence number of the
       window after it, which is the context's oldest window waiting for a
       carry
   * - ``ing_regs_form_valid``, ``ing_regs_form_bank``
     - out
     - pulse, 1
     - a window was formed and took its sequence number, and the bank it
       holds
   * - ``eng_ing_rd_valid/ready``, ``eng_ing_rd_ctx``, ``eng_ing_rd_addr``
     - in
     - ``CtxW``, ``RingAddrW``
     - ring beat reads
   * - ``ing_eng_rd_valid``, ``ing_eng_rd_data``
     - out
     - 64
     - read data, in request order
   * - ``sch_ing_free_valid``, ``sch_ing_free``
     - in
     - ``ring_free_t``
     - ring beats freed up to ``upto``; ignored when the tag is stale
   * - ``cmt_ing_carry_valid/ready``, ``cmt_ing_carry``
     - in
     - ``carry_t``
     - carries
   * - ``ing_regs_status``
     - out
     - ``ctx_status_t [NumCtx]``
     - context status
   * - ``ing_regs_bad_packet``
     - out
     - pulse
     - a packet was dropped

The parser queues each round, truncation and abort as one event
(``ing_evt_t``, four deep). The one-hot context, the one-hot round length and
the last beat are decoded before the queue, because the ring writer's commit
select has no time to decode them from the head. Beside each context's used
count the ring writer keeps a room bit for every round length from 1 to 8
beats, updated from the same sums as the count. The head's length and context
then pick one register bit, and no compare of the count lies ahead of the
commit select. The head event stays until its last beat is written, so the
ring writer also registers, a cycle ahead, whether a commit is under way and
whether its next beat is the last, and the beat count does not reach the
select either.

A waiting carry holds back new rounds, truncations and aborts. The loader's
read valid arrives late, so we keep it off the commit select and the used
counts, and use it only to hold the carry off the shared read port. The
select sees the loader's read of the cycle before instead, and on that read
one round, truncation or abort may pass a waiting carry. The carry then holds
back every later one and takes the first cycle with no loader read, once the
window is no longer a cycle behind the ring and the lookup is fresh. During a
load that reads every cycle the carry and the rounds behind it wait for the
load to end. Frees are not affected.

An abort must never wait for ring room, so the parser keeps a flag per
context from the abort pulse until the context's last abort event has left
the queue. A round of a flagged context at the head of the queue is popped in
one cycle without a ring, previous-round or information write and without a
room check, and passed to the window bookkeeping as an arrival. A window it
completes is formed and numbered and leaves aborted. The abort event behind
it then lands within a few cycles and empties the ring, so the next
experiment's rounds are taken even while no job of the context is taken.
Rounds of other contexts still wait for their own room. The pass is one more
term of the commit select, formed from registers beside the room bits, and
the used counts and room bits do not see it.

The parser keeps the free-running cycle count of the clean ``tlast`` beat of
every round with the round's event. At the round's commit the ring writer
writes it beside the schedule ID into the job information RAM, which holds 128
rounds per context (1,024 x 40 at full size, in eight 128 x 64 register
files). After the take the job builder reads the entries of the window's
rounds in order, and the read of the last round loads the stamp. The budget is registered at the take, and the deadline is
added from the two registers in two halves once the reads are done. A window
that is already aborted at the take reads no entry and is stamped with the
cycle of the take. Its context's ring was emptied by the abort, so the next
experiment's rounds may have reused its entries.

A window is formed, and numbered, in the cycle in which the ring event that
completes it lands in the window bookkeeping, however long it then waits for
the job builder. Per context the bookkeeping keeps the rounds still needed
for the next full window of the arriving experiment, whether a round lies
past the next window's start, and whether the experiment can still form
windows. A round forms a window when it is final or when it is the last one
needed, a truncation forms a last window when a round lies past the start,
and an abort's landing ends the experiment. The enable of the sequence
number is therefore a compare of a few register bits. In the cycle of the
formation the window latches its context's bit of ``regs_ing_tbl_bank`` and
raises ``ing_regs_form_valid`` with that bank, so a window formed in the
cycle of a swap keeps the old bank. The bank is written into a table of one
bit per window (``NumCtx`` x 512, flops), addressed by context and the low
nine bits of the sequence number, and read back at the take. Fewer than 512
windows of a context are formed and not taken: the parser holds a third
experiment until the take cursor has left one of two, and one experiment has
at most 128 ring rounds and two passed rounds formed and not taken. The
checker asserts the bound.

The job builder takes one formed window at a time. It picks a ready context
round-robin, registers the pick with a one-hot copy, and takes the window in
the next cycle. The window unit's per-context updates (take count, cursor,
start and ring beat) are enabled by the one-hot copy, and its output select
by the binary one, so the round-robin search ends at a register. A ready
window keeps its shape until it is taken, and the builder picks again only
after the take has cleared the ready bit, so the extra cycle only delays the
job's offer. The take cursor forms the same windows as the formation count
from the experiment entries, and the checker asserts that every take has a
formed window. The bank read at the take reaches ``job_t.tbl_bank`` in the
next cycle, well before the offer.

Every window of a context from its abort on leaves aborted. The window
bookkeeping keeps a flag per context from the abort pulse until the abort
lands, when the experiment entries are marked, and a window taken meanwhile
leaves aborted. A further abort still on its way keeps the flag. An abort of
the context from the pick until the job is handed over flags the job aborted,
as the abort would have flagged it in the scheduler's queue. While the job is
offered, an abort in a cycle without the take sets the flag in the next
cycle, and the flag never falls. The offered job keeps every other field
until the take. The scheduler reads the flag as it stands at the take, and an
abort in the cycle of the take is caught by the scheduler's queue instead.

Windows are taken without waiting for carries, and a carry walk follows the
take cursor. Its carrier is the oldest taken window whose carry has not
ended. The walk keeps per context the count of taken windows from the
carrier on (five bits), whether the carrier owes its carry, one bit per
taken window (16, by the low bits of its number) that says it owes none
because it is last or aborted, and the start round, ring beat and sequence
number of the window after the carrier, where the carry is aimed. The
carrier moves on at the end of its carry, or at once when it owes none, and
the window after it becomes the carrier. A carrier that is taken while the
count is zero loads the target from the take cursor. ``ing_sch_carry_wait``
and ``ing_sch_carry_seq`` report the target while the carrier owes its carry.
The scheduler's queue, preparation and solution buffers keep at most 12
windows in the walk, and the take stops short of its depth of 16 in case a
deeper scheduler were fitted. An experiment entry is released only when the
take cursor has finished it and the walk is empty, so while the walk holds a
carrier the take cursor is in the carrier's experiment and the carry finds
its tag.

The abort pulse clears the walk, whatever meets it in its cycle: a take, whose
window is then counted as owing no carry, or the end of a carry. A carry end
that reaches the walk while the carrier owes nothing is dropped. This covers
the last beat of a carry taken in the pulse cycle, whose end lands a cycle
after the pulse, and no window after an abort waits for a carry that an
aborted window never sends.

The carry lookup (tag, range, presence, end of experiment and the ring beat of
the carry's round) is registered, and the ring writer uses the answer of the
cycle before. The carry register keeps the rounds one and two before the
carry's round, so the range and presence tests are equality compares against
the walk's target, and the ring beat of each of the three rounds is summed
beside them. The answer is fresh when the carry kept its context, tag and
round and no field of that context that the lookup reads changed at the edge
(a take, a step of the walk, an abort pulse, an experiment switch or end, a
ring event or a carry end). A carry waits for a fresh answer
and keeps its priority over new rounds while it waits. The beats of one round
share a lookup, so only the first beat of a round, and a beat after a change
of its context, waits the extra cycle. The ingest checker asserts that the
answer a carry uses is the window's answer in the cycle of the carry.

Each context holds two experiment entries, and a cursor names the one whose
windows are formed. Both entries form their next window every cycle (rounds
present past the window start, the full-window and last-window tests, the
test that the experiment has finished, and the ring steps of both window
kinds), and the cursor selects the results. This keeps the cursor and its
fanout off the subtract and the compares. The ready bits and window shapes
are registered before the job builder sees them.

lbv_sched
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``ing_sch_job_*``
     - in
     - ``job_t``
     - formed windows
   * - ``ing_sch_carry_wait``, ``ing_sch_carry_seq``
     - in
     - ``[NumCtx]``, ``[NumCtx][SeqW]``
     - the oldest job waiting for its carry
   * - ``regs_sch_abort``
     - in
     - ``[NumCtx]`` pulse
     - host abort
   * - ``regs_sch_struct_req``
     - in
     - level
     - structural update requested
   * - ``sch_regs_struct_grant``
     - out
     - level
     - structural update granted, nothing in flight
   * - ``sch_regs_win_done_valid``, ``sch_regs_win_done_bank``
     - out
     - pulse, 1
     - a window's result was sent, and the bank it held
   * - ``sch_pg_start_valid/ready``, ``sch_pg_start_job``, ``sch_pg_start_half``
     - out
     - ``job_t``, 1
     - start prior generation into a half
   * - ``pg_sch_done``, ``pg_sch_done_parity``
     - in
     - pulse, level
     - priors of the started job are complete, and whether a mechanism word
       failed parity (the scheduler ORs it into the summary)
   * - ``sch_eng_load_valid/ready``, ``sch_eng_load_job``, ``sch_eng_load_buf``
     - out
     - ``job_t``, 1
     - load the detector vector into a buffer
   * - ``sch_eng_load_hold``, ``sch_eng_load_cancel``
     - out
     - level, level
     - the loader's job waits for its carry, or is cancelled by an abort
   * - ``eng_sch_loaded``
     - in
     - pulse
     - detector load complete, or cancelled
   * - ``sch_eng_start_valid/ready``, ``sch_eng_start_job``, ``sch_eng_start_half``, ``sch_eng_start_buf``, ``sch_eng_start_sol``
     - out
     - ``job_t``, 1, 1, 2
     - start a decode
   * - ``eng_sch_done_valid``, ``eng_sch_done_sum``
     - in
     - ``dec_sum_t``
     - decode finished and exported
   * - ``sch_cmt_start_valid/ready``, ``sch_cmt_start_job``, ``sch_cmt_start_sum``, ``sch_cmt_start_sol``
     - out
     - ``job_t``, ``dec_sum_t``, 2
     - commit a window
   * - ``cmt_sch_done``
     - in
     - pulse
     - commit finished, solution buffer free
   * - ``sch_ing_free_valid``, ``sch_ing_free``
     - out
     - ``ring_free_t``
     - ring beats freed
   * - ``sch_regs_events``
     - out
     - idle and first-prior events
     -

The engine is idle when every decode start has been answered by its done and
no start is taken in that cycle. Counting starts the cycle after the first
decode start. An idle cycle counts as ``IDLE_CARRY`` while the job in
preparation waits for its carry, whatever the state of its priors. Otherwise
it counts as ``IDLE_PRIOR`` while a job waits and the job in preparation has
not finished its priors (or none is in preparation yet), and as
``IDLE_INGEST`` while its priors are done and its load is not yet taken or
its start is offered and not yet taken. A started window that waits for its
detectors is counted by the engine (see Decode start ahead of the detector
load).
Cycles in which a prepared window waits for a free solution buffer count in
neither. ``FIRST_PRIOR`` counts the cycles from the first job's hand-over to
its prior generation done.

Each context has a queue of ``JobDepth`` jobs (4). The job RAM holds the jobs,
and flops hold each entry's deadline, the low ``PtrW`` + 2 bits of its
sequence number and whether it starts its experiment. A queued job lies
between one window before and two after the window that
``ing_sch_carry_seq`` reports, so those bits name that window and tell
whether a job comes after it. The ingest stamps a job's deadline from the
cycle of its last round's ``tlast`` beat and the context's ``BUDGET`` at the
take (see lbv_ingest), so the deadline does not depend on how long the job
waited for room in its queue. The deadline and
tag of each queue's oldest job are also held in registers of their own. They
are loaded with the entry that becomes the oldest when the read pointer moves,
or with the pushed job when it lands in an empty queue, so the compare below
starts from flops and never reads through a queue pointer. The pick runs in
three registered steps:

- the oldest jobs of every two contexts are compared, and the 28 outcomes
  and whether each context has a job are registered. A job that waits for
  its carry loses to one that does not. Otherwise a deadline is earlier when
  the top bit of its 32-bit difference to the other is set, and the lower
  context wins a tie. Two deadlines exactly 2^31 apart are each earlier than
  the other, and count as a tie;
- a tree of three levels, whose left branch holds the lower contexts, picks
  the context by those outcomes, and the choice is registered;
- the chosen queue is popped and its job read from the RAM.

The choice is therefore made on the heads of the cycle before, and the tree
selects only context numbers, so a deadline is never carried through it.

One job at a time is in preparation, and the next pick waits until that job's
decode has started. The registered outcomes therefore never concern a job
that has already been popped. A head waits for its carry when it is the
window that the ingest reports, or comes after it (the tag difference is
below 2^(``TagW`` - 1)) and does not start an experiment, because the window
before it cannot have committed. Such a head loses the pick to every head
that does not wait, because its decode cannot start before the window it
waits for is committed. A job of that kind in preparation starts
its priors and its load at once, and the load holds the rounds that the
carry reaches.

While ``regs_sch_struct_req`` is high, and for as long as the grant stays
high, the scheduler picks no job. Jobs already picked run through
preparation, decode and commit. The grant is registered and rises in the
cycle after the scheduler holds no picked job, no job in preparation and no
solution buffer. It falls in the cycle after the request falls, and picking
resumes in the cycle after that. The registers must keep the request high
until their last structural write is done. Jobs pushed meanwhile wait in
their queues. Idle cycles in which no job is in preparation and admission is
held count in no cause.

The scheduler raises ``sch_regs_win_done_valid`` in the cycle of
``cmt_sch_done``, with the bank of the window just sent, aborted windows
included. Every formed window therefore gives one formation event and one
release, and the registers can count the windows that hold each bank. The
commit unit raises ``cmt_sch_done`` in the cycle after the last beat of the
result, so the bank is free from the cycle after that beat. A load checked in
the release cycle already leaves the window out. A ``TBL_DATA`` write is
decided in the cycle after its handshake, so a write whose handshake came with
the last beat is decided in the release cycle and must still see the window.
The registers therefore judge a write by the count as it stands and a load by
the count less the release.

The checker ``lbv_sched_chk`` asserts in simulation that each context's jobs
arrive, start decode and commit in sequence, that no start or commit happens
for a job not handed over, that a pick never passes a waiting head with an
earlier deadline or, waiting for its carry, a head that does not, that the
head of a load is held while the ingest reports its job waiting, that the
loader takes one job at a time and holds, after its job's start, the last job
of that context to start, that the head registers match the oldest entries,
that nothing is
admitted while the structural update is requested or granted, and that the
grant comes only with nothing in flight.

The proof in ``dv/formal/sched`` runs the scheduler with two contexts of two
jobs against neighbours that take each start within two cycles and answer
within three, and end a held load only after its hold falls. A
neighbour model counts, per context, the jobs pushed, picked,
started and committed, and keeps their deadlines. Deadlines are multiples of
2^28, so ties, the wrap and differences of exactly 2^31 all occur. As the
ingest does, a context may report a job, pushed or about to be, as waiting
for its carry while the job before it has been pushed and has not started
its commit, with the head of its queue from one job before the reported one
to two after it. Every head from the reported job on counts as waiting.
It checks:

- each context's jobs start and commit in sequence, and the job started
  carries the deadline that was pushed with it;
- no context starts more jobs than were picked, picks more than were pushed,
  or commits more than it started, and at most ``JobDepth`` jobs wait;
- a pick never passes another context's head that has waited two cycles and
  has an earlier deadline, or the same deadline and a lower context, unless
  only the other head waits for its carry, and a head that waits for its
  carry never passes one that does not;
- nothing is picked while the structural update is requested or granted, the
  grant comes only with nothing in flight and no start offered, and it rises
  in the cycle after a request meets an empty pipeline;
- with work left and admission open, some step (a pick, a start taken, a done)
  happens at least every 8 cycles.

Every check is proved unbounded by k-induction, progress at depth 12 (so that
a stall of 8 cycles fits in the induction window) and the others at depth 4.
Invariants tie the queue pointers, each queued entry's tag and deadline, the
head registers, the job RAM, the job in preparation, the loader's job and the
solution slots to the neighbour model's counts, which are four bits wide and
compared only by difference, as the model's rule for carry waits is too.
Progress needs one more invariant: a load that outlives its job's start
belongs to the last job its context started. Without it the induction step
fails from an unreachable state in which the loader's tag names a window not
yet formed. The ingest may owe that window's carry for as long as the window
before it has not committed, and that window, skipped and of the same
context, waits for the held load to end before its ring free, so nothing
moves. Since a context may report a job older than its newest, the proof
also needs the rule that a skipped job frees its ring only once the loader
holds no job of its context. Note that the model's engine may end a decode
while its load is still held, which the block's engine does not. A cover
task of
30 cycles reaches two commits of each context, an earliest-deadline pick of
the higher context, a grant with a job waiting, a decode start taken while
its load's head waits for the carry, and a pick that passes an earlier head
waiting for its carry.

The engine takes the next start when it begins the sweep that exports the
window it has just decoded, so one sweep exports the old window and loads the
new one. When no start is offered at that moment it exports alone, and a later
start runs a load-only sweep. ``eng_sch_done_valid`` follows the export, so the
scheduler must offer the next start without waiting for the previous done.

lbv_prior_gen
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``sch_pg_start_*``, ``pg_sch_done``
     - in/out
     -
     - as above
   * - ``regs_pg_cfg``, ``regs_pg_tmpl``
     - in
     - ``ctx_cfg_t [NumCtx]``, ``tmpl_dir_t [MaxTemplates]``
     - configuration and template directory
   * - ``regs_all_tbl_*``
     - in
     - ``tbl_wr_t``
     - mechanism lists, and both banks of the schedule table, its directory,
       the PWL and the heating table
   * - ``eng_pg_rd_en``, ``eng_pg_rd_half``, ``eng_pg_rd_word``
     - in
     - 1, 1, ``WordW``
     - prior read for the load sweep
   * - ``pg_eng_rd_prior``
     - out
     - ``llr_t [NumBanks]``
     - priors of that word, one cycle later
   * - ``pg_regs_parity_valid``, ``pg_regs_parity_count``,
       ``pg_regs_parity_entry``, ``pg_regs_parity_table``
     - out
     - pulse, 3, 16, ``tbl_id_e``
     - parity errors of one cycle: how many, and the first (mechanism list,
       then directory, schedule, PWL, heating)

The prior buffer has two physically separate halves of ``SlotWords`` words of
128 priors. A decode reads the half its start names. For each window round the
slot fill reads the round's schedule 32 ion slots per cycle into one half of a
double-buffered slot scratch, forming idle LLRs through the PWL table and
transport LLRs through the heating table, while the lanes merge the previous
round from the other half. A fill is skipped when a round has the same
schedule ID as the last round filled in the same window, and when the
round's template has no words. A window whose blocks pass ``SlotWords`` ends
its job once the buffer is full, so it fills only the rounds looked ahead by
then (see the interface specification, Tables). The fill pipeline has five
stages (schedule words, table indices, PWL and heating entries, the two halves of the slope product, the
product shifted by ``PWL_SHIFT``), so a fill of 256 slots takes 13 cycles. A parity error in a
schedule, PWL or heating word is reported from the stage after the check
that finds it.

The latest path of the schedule path ran from the job's bank register through
the table bank select, the slot rotation and the parity tree of stage 1. The
bank register also selects every PWL and heating entry, so its buffer tree
headed that path. We changed three things:

- The schedule RAMs and their read select take a copy of the bank register
  (``sched_bank_q``). The copy has a reset and the original has none, so
  synthesis keeps both.
- Each schedule word is checked as it leaves its RAM, and the bad bits are
  registered in RAM bank order and turned to slot order in stage 2
  (``stage2_sched_bad``), in parallel with the PWL lookup.
- The masks of ``PWL_SHIFT`` that find the end of the PWL table and the
  fraction are registered at the job start, so stage 1 keeps only the shift
  of the index.

The banked tables keep both banks: the schedule table has a RAM of its own for
each bank in each fill bank, the directory RAMs are twice as deep and take the
bank as their top address bit, the PWL table
is one flop array of both banks, and the heating table is two flop arrays of
2,304 bits. A job latches ``job_t.tbl_bank`` at its start and reads that bank
until its priors are done.

Units of the prior generator
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The prior generator is built from four units, and ``lbv_prior_gen`` itself
holds only their instances and the wiring between them:

- ``lbv_prior_gen_mech``, the mechanism path, holds the job, the round
  lookahead, the address walk, the slot fill control, the mechanism lists with
  their table writes, the merge pipeline's valids and the stages up to the
  decode (stages 0 to 4). It also gathers the parity reports and raises the
  done.
- ``lbv_prior_gen_sched``, the schedule path, holds the schedule tables, the
  directory, the PWL and heating tables and the slot scratch. It registers
  the table bus on entry, as the VNU's leg table does, so its tables take a
  write one cycle after the record pool and the commit unit, and the fill's
  wait on a schedule write takes the registered write.
- ``lbv_prior_gen_lane`` merges the mechanisms of one lane (stages 5 to 8),
  and is instantiated 16 times.
- ``lbv_prior_gen_buffer`` holds the two halves, the flops that stage groups
  0 to 6 of a word, and the engine's read.

We kept the done with the job state. The busy flag gates the start, the
lookahead, the issue and the fill start, and the done waits for the walk, all
eight stages and the fill, so a done in the buffer would have taken the busy
flag and each of those conditions across ports. The buffer takes only the
valid, word and group of stage 8, the job's prior half and the lanes'
priors.

Four paths cross the mechanism path without a register, each a few gates
deep:

- The schedule path's parity reports merge into ``pg_regs_parity_*``.
- ``sched_mech_fill_busy`` gates ``mech_sched_fill_start``.
- ``sch_pg_start_valid`` forms ``mech_sched_job_start``, which enables the
  schedule path's bank and PWL shift registers.
- ``sched_mech_fill_done`` lets the lookahead take the next round, which
  drives ``mech_sched_dir_rd_en``, the enable of the directory RAM. This path
  leaves the schedule path from a register and returns to it.

Slot reads between the two paths
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The merge pipeline reads one group of 16 mechanism words a cycle. After the
address (stage 0) it has eight stages:

- Stage 1 has the words from the lane RAMs. Their parity is checked, and the
  first bad word of a job is reported from here. Their slot numbers go to the
  schedule path with the scratch half of the group and the stage 1 valid
  (``mech_sched_rd_slot``, ``mech_sched_rd_half``, ``mech_sched_rd_en``).
- Stage 2 has the registered mechanism words in the mechanism path and the
  registered slot numbers, half and valid in the schedule path, which selects
  each slot from the named half.
- Stage 3 has the slot values and the mechanism words. The schedule path
  registers the sign, magnitude and bad bit of the idle and transport values
  of each slot, enabled by its stage 2 valid, and the mechanism words are
  registered beside them in the mechanism path.
- Stage 4 has the decoded mechanisms, after the kind select and the static
  decode.
- Stages 5 to 8 are the merge lanes. A word is written to the prior buffer
  with its group 7 at stage 8.

Bad slots are gathered per lane at stage 4 and for the word at stage 5, and
only mark the job's done. The schedule, PWL and heating reports come from
the fill, not from the read.

The scratch is read in stage 2. A fill of a half starts no earlier than the
cycle after the last issue of the round that reads it, and its first write
comes six cycles after its start, so the last read of a half is always done
before the half is written again. That last read can fall in the fill's
first busy cycle. The checker's rule that the half being filled is never read
therefore starts in the fill's second cycle, and it is taken at the schedule
path's registered valid and half, so it covers the read itself. The swap of halves at a
round boundary and the fill skip do not depend on the later stages.

Two registers split the path from the mechanism RAM to the decode:

- The schedule path registers the slot numbers, the half and the valid as
  they arrive, so that the 256:1 scratch select starts at its own flops and
  carries no port budget. The slot numbers leave the RAM's read data and,
  counted from the clock tree, reach ``rd_slot`` some 495 ps after the
  macro's clock at WC through the RAM wrapper's read select. The select
  behind the ``rd_half`` select does not fit in the rest of that cycle. The
  mechanism path keeps its stage 2 register of the words for the decode.
- The slot values are registered inside the schedule path, so that the
  select ends in flops beside the scratch and not in the mechanism path's
  kind select at the opposite edge of the unit.

Each of the two registers adds a cycle to every job's priors done and to
``FIRST_PRIOR``. The pipeline still takes one group a cycle, so the rate of
16 priors per cycle is kept, and a window's prior generation overlaps the
decode before it. The read enable, the half and the slot numbers share one
port pair, whose shares of the cycle are given in Synthesis, section Port
pairs. The slot value outputs leave flops and keep the default budget.

Each table read counts once per cycle however many of its words are bad: the
mechanism read, the directory, the schedule read, the PWL and the heating
lookups. So up to four reports meet in one cycle, and ``pg_regs_parity_count``
carries all of them.

lbv_bp_engine
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``sch_eng_load_*``, ``eng_sch_loaded``
     - in/out
     -
     - detector load
   * - ``sch_eng_start_*``, ``eng_sch_done_*``
     - in/out
     -
     - decode
   * - ``eng_ing_rd_*``, ``ing_eng_rd_*``
     - out/in
     -
     - ring reads
   * - ``eng_pg_rd_*``, ``pg_eng_rd_prior``
     - out/in
     -
     - prior reads
   * - ``eng_sol_wr_en``, ``eng_sol_wr_spare``, ``eng_sol_wr_buf``, ``eng_sol_wr_word``, ``eng_sol_wr_bits``
     - out
     - 1, 1, 2, ``WordW``, 128
     - hard-decision export, to the window's buffer or to the spare
   * - ``eng_sol_swap_valid``, ``eng_sol_swap_buf``
     - out
     - pulse, 2
     - exchange the spare with the window's buffer
   * - ``regs_eng_cfg``, ``regs_eng_tmpl``, ``regs_eng_alpha``, ``regs_eng_beta``
     - in
     -
     - configuration
   * - ``regs_eng_relay_enable``, ``regs_eng_relay_legs``, ``regs_eng_relay_solutions``
     - in
     - 1, ``LegW``, ``LegW``
     - relay settings, already clamped (legs 0 to 4, solutions at least 1)
   * - ``regs_all_tbl_*``
     - in
     - ``tbl_wr_t``
     - graph records and the leg table
   * - ``eng_regs_events``
     - out
     - ``events_t``
     - record, edge, stall, iteration, window, decode-cycle, graph and parity events

Inside the engine:

- ``lbv_graph_store`` holds the record pool, the two detector buffers and the
  loader. At a leg start it walks the window's rounds, issues groups in phase
  order with the stitched addresses and resolved syndrome bits
  (``issue_rec_t``), asks the scoreboard before each group, and stops on the
  iteration limit, a graph error or ``conv_gs_stop``. It reports
  ``gs_eng_leg_done`` with the iterations run and the graph error, and
  ``gs_eng_words`` (the window's total block words) for the sweep.
- The group rules are checked in the read stage of the issue, behind the
  record RAM. The loader registers each round's ``cs_words`` beside its
  ``cs_base``, and a valid half whose slot is not below its round's
  ``cs_words`` marks the record in error, so the group stops the leg before
  it issues. With the loader's sum check this keeps the rounds' check-state
  words apart. We need that because the scoreboard holds posterior slots
  only, and a row that reads a word still being written by another row would
  get stale state. The compare runs beside the add of ``cs_base`` and is no
  deeper than it.
- The loader registers the template directory on entry, because the reader's
  share of the ``regs_gs_tmpl`` pair left too little of the cycle for the
  16-way select and the sums at full size. It sees each directory write one
  cycle after the other units. The directory is written only under the
  structural grant, and no window's walk starts within a cycle of a write.
- ``lbv_hazard_sb`` holds a pending bit per slot. The issue register
  (``gs_sb_issue_*``) sets bits and the write stage (``eng_sb_wr_*``) clears
  them. The group checked in cycle c is looked up in c-1, so that the slot
  selection and the OR over its 256 bank entries end in a register. The graph
  store names that group in ``gs_sb_ahead_*``: the group after the head when
  the head's last record leaves in c-1, the head otherwise. A slot blocks the
  group when it is pending and not written in c-1, c or c+1, or when the
  record on the issue register or the record entering it (``gs_sb_next_*``)
  names it. The writes of c and c+1 are the engine's delay-line taps at t+18
  and t+17 (``eng_sb_ahead_*``). In c, ``sb_gs_clear`` says that the group's
  first record may enter the issue register in the next cycle, which may be
  the cycle of its last blocking write. It is the registered lookup gated by
  the check, so no path runs from the pending bits to the issue register in
  one cycle.
- ``lbv_post_mem`` has 128 banks of ``post_word_t``, one read and one write per
  bank per cycle, with same-word forwarding from write to read.
- ``lbv_benes`` is one network, instantiated for reads (banks to lanes) and
  writes (``Reverse = 1``, lanes to banks), ``LatBenes`` cycles each.
- ``lbv_cnp`` takes ``cnp_ctl_t`` and ``first_iter`` at t and 16 ``lane_rd_t`` at
  t+6, holds its 512-word check-state RAM, and gives ``Q``, ``R_new`` and two
  ``seg_result_t`` at t+14. It takes each row's syndrome bit from the record
  in every iteration. A row of no edges names no column, so nothing holds its
  next iteration behind its own check-state write, and only the bit from the
  record is safe for it.
- ``lbv_vnu`` applies the memory term on the bank side (with the memory-value
  banks and the gamma of the running leg), forms P_new and the flips on the
  lane side, and runs the sweep: it loads priors, exports signs to the
  solution store and, with the relay built in, forms the weight and the
  restart values. It forwards a restart write that is due in the next cycle
  to a pipeline read of the same word (see ``lbv_relay``).
- ``lbv_relay`` sequences the legs of a window (see below). Without the relay
  (``HasRelay = 0``) the controller runs one leg and commits it as it ends.
- ``lbv_conv`` takes the flips, the row results and the delayed row controls
  at t+15, credits rows, raises ``conv_gs_stop`` at a converging group end and
  kills the write-back of every later record of the leg. The delay line counts
  iterations at t+15 on kept records, because up to 15 records can issue after
  the converging group.
- The memory value M is written at t+2, when it is formed. The scoreboard
  keeps the next read of the slot at t+19 or later, so this is exact.
- ``lbv_bp_engine_ctl`` holds the window and leg control and the relay. It
  starts each VNU sweep with a ``sweep_cmd_t`` (``eng_vnu_sweep``), taken in
  the start cycle, and each post-processor step of the VNU with an
  ``osd_step_t`` (``eng_vnu_osd``). The VNU answers with ``sweep_status_t``
  and ``osd_step_status_t``, and the outcome of each window reaches the report
  unit as one ``window_outcome_t``.
- ``lbv_bp_engine_pipe`` carries each record from issue to the bank write and
  holds the write and convergence registers (see below).
- ``lbv_bp_engine_report`` reports parity errors and registers the engine
  events. ``decode_cycle`` is high from the cycle after a start is taken until
  the engine is idle again, and ``window`` counts decoded windows only.
- ``lbv_bp_engine`` itself holds only these instances and the wiring between
  them, so every gate of the engine is in one of its units.

Issue sequencer
^^^^^^^^^^^^^^^

The sequencer in the graph store's issue names one record per cycle. It keeps
a cursor and a last-record flag for each round, and a copy of the current
round's cursor (``record_q``) so that the pool's ``group_last`` lookup starts
at a register. After a group it picks the next round of the phase. The pick
was the latest path of the graph store, so we keep it away from the binary
round register:

- ``round_onehot_q`` holds the current round one-hot beside ``round_q``, and
  ``ahead_q`` holds the active rounds above it. The next round is the lowest
  of ``ahead_q``, or on a wrap the lowest other active round, and both picks
  are priority trees on flops.
- Each candidate (the lowest round ahead, the lowest on a wrap and the
  current round) meets the cursors in an AND-OR of its own, and the pick then
  selects one of the records.
- A leg passes three setup states before its first fetch, because the phase
  count fans out to the residue of every round. ``SeqLoad`` registers which
  rounds hold records and which rounds belong to each phase (j mod P).
  ``SeqMask`` registers each phase's rounds, the first of them and whether
  there is any. ``SeqStart`` picks the first phase with rounds, loads the
  current round, record and cursors, and registers for each phase the phase
  that follows it, with that phase's rounds, first round and first record.
- The following phase is the next one with rounds, or the phase itself when
  no other has any. A step past the last phase wraps into the next iteration
  and ends the leg at its limit. A phase end therefore takes the following
  phase from flops selected by ``phase_q`` alone, and empty phases cost no
  cycle. Every round of the following phase stands at its first record at a
  phase end, so that record comes from the window layout and not from the
  cursors.
- ``round_q`` is encoded from the one-hot pick and only addresses the window
  layout in the fetch stage.

The leg start does not gate the fetch. A fetch in the leg start's cycle reads
the pool, is dropped before the read stage and the sequencer restarts, so the
engine control's state decode reaches only shallow logic in the graph store.
The pool writes its ``group_last`` copy one cycle after the record, because
the lane select and the entry decode did not fit before the 768 write enables.
Records are written only while no window reads them, under the structural
grant, so the fetch does not wait on the pool's writes and the graph store's
checker asserts that no write meets a fetch.

Two paths into and out of the record RAM are cut at flops:

- The pool decodes the table bus lanes at its input and registers the lane
  flags, the commit and the entry beside the bus register. The RAM enable,
  write and address then start at flops, and a record is still written one
  cycle after its last word.
- The read stage registers the parity of each record word, and the
  resolve stage ORs them on the way to the record FIFO. A record's
  ``parity_bad`` enters the FIFO in the same cycle as before, so the order of
  first errors is unchanged.

The phase count P of a leg comes from the window record of the engine
control (``eng_gs_phases``), which samples ``CFG0.P`` with the iteration
limit when the decode start is taken. A host that clears ``enable`` and
rewrites ``CFG0`` while the window decodes therefore does not change the order
of its later legs.

Post-processor in the engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface specification (Post-processor) fixes what it computes. Inside
the engine it is a sequence of the engine control, passes issued by the graph
store, marks written by the VNU's lane side, walks and flip writes by the sweep
engine, rows formed beside the CNPs, and the solve in ``lbv_osd``. The unit
short names add ``osd`` (``lbv_osd``) and ``rows`` (``lbv_osd_rows``).

.. list-table:: Steps of the engine control
   :header-rows: 1

   * - Step
     - Unit that works
     - Ends with
   * - tag clear
     - sweep engine rewrites every slot of the window's words with tag 0,
       posterior unchanged
     - ``vnu_eng_osd.clear_done``
   * - mark pass
     - graph store issues one iteration with ``pass = PassMark``; the VNU's
       lane side writes the marked words
     - the pass drained; the control saw whether any row had residual 1 (row
       results at t+15, ``satisfied`` clear on a row's last segment)
   * - index walk 0 and 1
     - sweep engine reads the window's words, numbers marked slots of the
       generation one per cycle, writes the index into each, and sends each
       column to ``lbv_osd``
     - ``vnu_eng_osd.walk_done``, with ``walk_overflow``
   * - gather 0 and 1
     - graph store issues one iteration with ``pass = PassGather``;
       ``lbv_osd_rows`` sends rows to ``lbv_osd``
     - the pass drained and the last row written; ``osd_row_overflow``
   * - solve
     - ``lbv_osd``
     - ``osd_ctl_solve_done`` with ``osd_ctl_consistent``
   * - grow pass
     - as the mark pass, ``pass = PassGrow``
     - the pass drained
   * - flip write
     - ``lbv_osd`` streams the solution's columns, the sweep engine writes them
     - ``osd_ctl_flip_done``

Passes are legs of one iteration that the graph store issues with
``first_iter`` set, the issue flag ``pass`` and the iteration parity held at
the *mark parity*, 1. The tag clear first writes tag 0 into every slot of the
window's words, because slots that no record names keep the tag of the last
sweep while the rows' words carry the last iteration's parity, and the index
walks read every slot. Every slot then compares as unmarked, and a word marked
by a pass is written with tag 1. Convergence does not stop or kill a pass, and the record, edge,
stall and iteration events are not raised for it. The scoreboard is active as
in any iteration, and every issued slot is cleared at its write slot whether
its lane writes or not.

On the bank side, the VNU reads a pass's words with no memory term and no
memory-value write, and puts the mark (tag equal to the record's parity) in
the lane's ``sign_stored`` field. The CNP computes the residual from the sign
of ``post`` in a pass. At t+14 each CNP gives, beside its lane outputs, a flag
per lane (``cnp_vnu_row_flag``): in a mark pass the residual of the lane's row,
in a grow pass whether the row reads a column marked with generation 0.
The VNU's lane side then writes a lane (its ``lane_wr_t.valid``) only when the
pass marks it: an unmarked lane whose flag is set, with ``osd_word_t`` of
generation 0 (mark) or 1 (grow) and the tag of the record. In a gather pass no
lane writes. The pipe gives the write network's per-bank valid at the bank
write (``pipe_vnu_wr_keep``) and the pass kind (``pipe_vnu_wr_pass``): in a
pass a bank writes only where both its address and its lane are valid.

``lbv_osd_rows`` takes the CNPs' lane outputs at t+14 in a gather pass. For
each row (a half of a paired processor, a processor's row, or a row of two
records accumulated over the group's two records) it forms the set of the
indices of its marked lanes and its residual, and sends the rows that read at
least one indexed column to ``lbv_osd`` in credit order, up to 16 in a cycle.

``lbv_osd`` holds the column table (128 ``osd_col_t``), the matrix (256 rows
of 128 columns and the residual, interleaved by row slot mod 16 behind a
16-way compaction so that the 16 rows of a cycle are written at once), the
elimination and the flip list.

.. list-table:: lbv_osd ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``ctl_osd_clear``
     - in
     - pulse
     - post-processing of a window starts: column table and matrix empty
   * - ``vnu_osd_col_valid``, ``vnu_osd_col``
     - in
     - 1, ``osd_col_t``
     - column appended at index ``osd_vnu_col_count`` by an index walk
       (never sent past index 127)
   * - ``osd_vnu_col_count``
     - out
     - ``OsdColW + 1``
     - columns in the table (0 to 128), from which walk 1 numbers
   * - ``ctl_osd_gather``
     - in
     - pulse
     - a gather pass starts: matrix emptied, row count 0, overflow clear
   * - ``rows_osd_valid``, ``rows_osd_row``
     - in
     - 16, ``osd_row_t`` x 16
     - gathered rows; valid rows in credit order, lowest port first, any
       pattern of valid ports
   * - ``osd_ctl_row_overflow``
     - out
     - 1
     - more than 256 rows since the gather pulse
   * - ``ctl_osd_solve``
     - in
     - pulse
     - solve the matrix over columns 0 to ``osd_vnu_col_count - 1``
   * - ``osd_ctl_solve_done``, ``osd_ctl_consistent``
     - out
     - pulse, 1
     - solve ended, and its outcome
   * - ``ctl_osd_flip``
     - in
     - pulse
     - stream the columns of the solution (after a consistent solve)
   * - ``osd_vnu_flip_valid``, ``osd_vnu_flip``
     - out
     - 1, ``osd_col_t``
     - one flipped column per cycle, in ascending index; ``sign`` is the
       decision before the flip
   * - ``osd_ctl_flip_done``
     - out
     - pulse
     - after the last flipped column, or alone when the solution is empty

.. list-table:: Engine ports that the post-processor adds
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``regs_eng_osd_enable``, ``regs_eng_osd_grow``
     - in (engine)
     - ``OSD`` fields, sampled at decode start
   * - ``eng_gs_pass``, ``eng_gs_pass_parity``
     - ctl to graph store
     - pass kind of the leg started by ``eng_gs_leg_start``, and its parity
   * - ``issue_flags_t.pass``
     - graph store to pipe, CNPs, VNU
     - pass kind of the issued record
   * - ``pipe_vnu_pass_t14``
     - pipe to VNU and ``lbv_osd_rows``
     - pass kind of the record at the CNP outputs
   * - ``cnp_vnu_row_flag``
     - CNP to VNU
     - per lane at t+14: row residual (mark pass) or row reads a
       generation-0 column (grow pass)
   * - ``pipe_vnu_wr_pass``, ``pipe_vnu_wr_keep``
     - pipe to VNU
     - pass kind and per-bank lane valid at the bank write
   * - ``eng_vnu_osd.walk_start``, ``walk_gen``, ``mark_parity``
     - ctl to VNU
     - index walk of one generation over ``eng_vnu_sweep.export_words`` words
   * - ``vnu_eng_osd.walk_done``, ``walk_overflow``
     - VNU to ctl
     - walk ended; a slot found past index 127
   * - ``eng_vnu_osd.clear_start``, ``vnu_eng_osd.clear_done``
     - ctl to VNU, VNU to ctl
     - tag clear over ``eng_vnu_sweep.export_words`` words
   * - ``eng_vnu_osd.flip_start``
     - ctl to VNU
     - flip write: the VNU writes each ``osd_vnu_flip`` as it comes
   * - ``events_t.osd_*``
     - report to registers
     - window outcome with the window event, and ``osd_cycle``
   * - ``pipe_conv_valid_t15``
     - pipe to ``lbv_conv``
     - a BP record at t+15, so that no pass is credited, stopped or killed
   * - ``pipe_ctl_resid``
     - pipe to ctl
     - pulse at t+16: a row of the mark pass ended with residual 1
   * - ``ctl_rpt_osd_busy``, ``ctl_rpt_window_osd*``
     - ctl to report
     - post-processor running, and the window's outcome with its done

.. list-table:: lbv_osd_rows ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``pipe_rows_valid_t14``, ``pipe_rows_pass_t14``
     - in
     - 1, ``osd_pass_e``
     - record at the CNP outputs and its pass kind
   * - ``cnp_rows_q``, ``cnp_rows_mark``, ``cnp_rows_lane_valid``
     - in
     - ``post_t`` x 128, 128, 128
     - lane words as read, marks (``cnp_vnu_sign`` in a pass) and lane valids at t+14
   * - ``cnp_rows_seg``
     - in
     - ``seg_result_t`` x 16
     - row results at t+14
   * - ``rows_osd_valid``, ``rows_osd_row``
     - out
     - 16, ``osd_row_t`` x 16
     - gathered rows at t+16, from registers; the row of processor k, half h
       on port 2k+h

The control's steps are spaced so that no read meets a write in flight. The
tag clear starts two cycles after the last leg's drained end and each walk two
cycles after its pass drained, so their first bank read follows the last bank
write (t+19). The solve pulse follows the gather's drain by two cycles, after
the last row (t+16) is in the matrix, and the export sweep starts two cycles
after ``osd_ctl_flip_done``. A flip column is read in its cycle and written
back in the next with its sign inverted, so the index stays in the word.
``osd_cycle`` is high from the cycle after the last leg ends to the cycle
before the export sweep starts.

In ``lbv_osd`` an appended column is registered and written a cycle later with
its rank in (reliability, index) order, found by comparing it with every older
column and adding the results in a tree. The older columns of a higher
reliability move up by one, so the order is ready when the solve starts. The
16 rows of a cycle land at once in 16 banks of 16 row slots, each bank taking
the port whose prefix count of valid bits matches its own offset from the row
count. The elimination takes three cycles a column (select the lowest
candidate row, fetch the pivot row, XOR it into the rows that hold the
column), and the fetch also reads the next column, corrected in the XOR
cycle, so the next select follows at once. A solve of N columns takes
3N + 5 cycles (389 at 128). The flip list scans the pivot columns in N + 3
cycles and then streams the flipped ones back to back. The matrix, the table
and the ranks are some 39,000 flops.

lbv_bp_engine_pipe
~~~~~~~~~~~~~~~~~~

The delay line takes each record's flags, Benes control and bank addresses at
issue (t) and gives them back at the taps where the other units need them.
Every field moves one stage a cycle through flops, and a stage loads only when
the stage before it holds a record. The Benes control (832 bits) runs 15
stages, to the read network at t+3 and the write network at t+15. The bank
addresses (1,152 bits) run 19 stages and are tapped at t+17 and t+18 for the
scoreboard, which sees the writes of the next two cycles, and at t+19 for the
bank write. The kill and the iteration tag join the line at t+16.

The delay line holds some 34,000 flops. Each stage is a register of its own
and no larger than 1,152 bits, so none of it is mapped to macros. We moved the
two fields out of register files because the files' write data came straight
from the issue ports, and in layout their clock reached the macros some 100 ps
after the neighbouring registers, so their 50 ps of hold could not be met.

The unit also holds the write register, which takes the write network's
posteriors at t+18, and the convergence register, which takes the CNPs' row
results at t+14 for ``lbv_conv`` at t+15. It marks an iteration at t+15 on the
first kept record after a leg start and on each kept record whose iteration
parity differs from the kept record before it.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``gs_pipe_issue_valid``, ``gs_pipe_iter_parity``, ``gs_pipe_group_last``, ``gs_pipe_pair``
     - in
     - 1, 1, 1, ``NumCnp``
     - record at issue (t) and its flags
   * - ``gs_pipe_benes``, ``gs_pipe_bank``
     - in
     - ``BenesBits``, ``bank_addr_t`` x 128
     - Benes control and bank addresses at issue
   * - ``ctl_pipe_leg_start``
     - in
     - pulse
     - leg start, clears the iteration count
   * - ``pipe_rdn_valid_t3``, ``pipe_rdn_ctl_t3``
     - out
     - 1, ``BenesBits``
     - read network at t+3
   * - ``pipe_vnu_valid_t14``
     - out
     - 1
     - CNP outputs valid at t+14
   * - ``cnp_pipe_seg``, ``pipe_conv_seg_t15``
     - in/out
     - ``seg_result_t`` x 16
     - row results at t+14, registered for the convergence check
   * - ``pipe_eng_valid_t15``, ``pipe_wnb_ctl_t15``, ``pipe_conv_pair_t15``, ``pipe_conv_group_last_t15``
     - out
     - 1, ``BenesBits``, ``NumCnp``, 1
     - write network and convergence at t+15
   * - ``conv_pipe_kill``
     - in
     - 1
     - write-back of the record at t+15 killed
   * - ``pipe_eng_iteration``
     - out
     - pulse
     - an iteration kept, at t+15
   * - ``pipe_gs_wb_valid_t17``, ``pipe_gs_wb_addr_t17``, ``pipe_gs_wb_valid_t18``, ``pipe_gs_wb_addr_t18``
     - out
     - 1, ``bank_addr_t`` x 128
     - scoreboard look-ahead at t+17 and t+18
   * - ``wnb_pipe_post``
     - in
     - ``post_t`` x 128
     - posteriors from the write network at t+18
   * - ``pipe_eng_wb_valid``, ``pipe_eng_wb_addr``
     - out
     - 1, ``bank_addr_t`` x 128
     - bank write at t+19
   * - ``pipe_vnu_wr_kill``, ``pipe_vnu_wr_tag``, ``pipe_vnu_wr_post``
     - out
     - 1, 1, ``post_t`` x 128
     - kill, iteration tag and posteriors of the bank write

lbv_bp_engine_report
~~~~~~~~~~~~~~~~~~~~

Each table's parity error is reported once per window, over all of its legs,
and the window's reads have ended before the next window is accepted. A leg
table error that meets one of the graph pool waits one cycle, so that both
reach the registers. The events leave the unit from its own register.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``sch_rpt_start_valid``, ``ctl_rpt_start_ready``
     - in
     - 1, 1
     - decode start taken, which clears the parity reports
   * - ``gs_rpt_parity_event``, ``gs_rpt_parity_entry``
     - in
     - pulse, 16
     - graph pool parity error and its entry
   * - ``vnu_rpt_parity_event``, ``vnu_rpt_parity_entry``
     - in
     - pulse, 16
     - leg table parity error and its entry
   * - ``ctl_rpt_busy``, ``ctl_rpt_det_wait``, ``ctl_rpt_osd_busy``
     - in
     - 1, 1, 1
     - engine control activity
   * - ``ctl_rpt_window``
     - in
     - ``window_outcome_t``
     - outcome of the window that ended, for one cycle
   * - ``gs_rpt_record``, ``gs_rpt_edges``, ``gs_rpt_stall``, ``gs_rpt_load_owed``
     - in
     - pulse, 8, 1, 1
     - issue activity, and a detector load held for its carry
   * - ``pipe_rpt_iteration``
     - in
     - pulse
     - an iteration kept
   * - ``rpt_regs_events``
     - out
     - ``events_t``
     - the engine's events (``eng_regs_events``)

lbv_relay
~~~~~~~~~

The leg sequencer sits in the engine controller. It samples ``RELAY`` at the
decode start, holds it beside the settings of the window still running, and
takes it over when the window's first leg starts. At each leg end it decides
from registered state in one cycle whether another leg runs, whether the leg
is swept and how the window is committed.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``regs_eng_relay_*``, ``ctl_relay_start``
     - in
     - 1, ``LegW``, ``LegW``, pulse
     - settings, sampled on the decode start
   * - ``ctl_relay_window``, ``ctl_relay_sol``
     - in
     - pulse, 2
     - the window's first leg starts, and its solution buffer
   * - ``ctl_relay_leg_end``, ``ctl_relay_converged``, ``ctl_relay_graph_error``
     - in
     - pulse, 1, 1
     - last drain cycle of a leg and how it ended
   * - ``relay_ctl_leg_sweep``, ``relay_ctl_restart``, ``relay_ctl_export``
     - out
     - 1, 1, 1
     - with the leg end: run a leg-end sweep, restart the next leg, export
       the leg's decisions with the window's export sweep
   * - ``relay_ctl_window_converged``, ``relay_ctl_legs``
     - out
     - 1, ``LegW``
     - with the leg end: the window's ``converged`` and ``legs`` if it ends here
   * - ``relay_ctl_leg``, ``relay_ctl_busy``
     - out
     - ``LegW``, 1
     - running leg, and a candidate still being weighed
   * - ``vnu_relay_weight_valid``, ``vnu_relay_weight``
     - in
     - pulse, ``WeightW``
     - weight of the last leg-end sweep
   * - ``relay_sol_swap_valid``, ``relay_sol_swap_buf``
     - out
     - pulse, 2
     - keep the candidate

A leg that leaves another leg to run ends with a leg-end sweep over the
window's words. The sweep reads P and the window's own priors (its prior half
stays held until the window's export), writes the hard decisions to the spare
buffer, sums the priors of the slots with decision 1 and writes
``P = sat10(prior + g)`` and ``M = g`` with the next leg's gamma, whose table
entry is loaded as the sweep starts. The priors masked by the decisions are
registered beside the exported signs, then summed in groups of 8 lanes, over
the 16 groups, and into the running total, one register stage each, so the
weight is out three cycles after the sweep, while the next leg runs. A converged candidate is kept when no
solution is held or it is strictly lighter, and keeping it exchanges the spare
with the window's buffer in ``lbv_sol_store``.

A last leg is swept only when it converged and an earlier solution is held,
to weigh it, and the export sweep then exports nothing. Otherwise its decisions
go to the window's buffer in the export sweep, or nothing is exported when an
earlier solution stands. A graph error ends the window at once and exports the
stopped leg.

The sweep overlaps both legs. Its first read shares a cycle with the last
bank write of the leg before, which the bank forwarding path serves. P and M
are written two cycles after they are read: the restart product is
registered after the bank read, and the sum and the saturation sit before the
bank write. The next leg starts
two cycles after the sweep, while the sweep still runs, and the controller
holds its first group (``eng_gs_issue_hold``) until the sweep reads its
second-last word. A held group is neither looked up nor checked, so it issues
two cycles after the hold ends, in the cycle after the sweep's last read and
one cycle before the sweep writes that word. The sweep therefore names the
word in its data stage (``sweep_wr_next_*``), the VNU registers a match
against each bank's read word, and a matching read takes the written P in
the multiply stage in place of the bank's old word. Such a read is always a
first-iteration read outside a pass, so neither the tag nor the memory term
is needed. A read one cycle later meets the write in the bank forwarding
path. The memory-value banks do not forward, and a leg reads them only from
its second iteration on.

.. list-table:: Leg timing, from the leg's last issue in cycle t
   :header-rows: 1

   * - Cycle
     - Step
   * - t + 1
     - ``gs_eng_leg_done``, or as late as t + ``LatPipe`` - 2 when the leg
       stops on convergence while its next group waits at the scoreboard
   * - t + ``LatPipe`` - 2
     - leg end and the decision, once the leg is done, the sweep before it
       is done and its weight is taken
   * - t + ``LatPipe`` - 1
     - leg-end sweep starts, the next leg's entry is loaded
   * - t + ``LatPipe``
     - last bank write, and the sweep reads word 0
   * - t + ``LatPipe`` + 1
     - next leg starts (``ctl_leg_start``) with its first group held
   * - t + ``LatPipe`` + ``words`` - 2
     - hold ends, and the first group is looked up
   * - t + ``LatPipe`` + ``words``
     - first issue of the next leg, its bank read given the last word's
       restart value by the VNU
   * - t + ``LatPipe`` + ``words`` + 1
     - the sweep's last write and done, and the weight three cycles later

The gap from a leg's last issue to the next leg's first issue is therefore
``words`` + ``LatPipe`` cycles, 179 cycles for a full-size window of 160
words. In a window of fewer than 18 words the next leg's own record fetch can
take longer than the sweep and set the gap. The leg's first check waits for
three records in the record FIFO or for the end of fetch. The sequencer
fetches its first record four cycles after the leg start and one record in
every cycle after that, also across empty phases, so the three records are
fetched by the sixth cycle. The engine's checker asserts a gap of at most
``LatPipe`` + max(``words``, 18) on every restart. The engine's unit test measures 35
cycles over 16 words, and at most 30 over its windows of 2 words (one record
per iteration in round 0, limit 3) and 4 words (the record in round 2 after
two empty rounds, limit 4). Of the top-level relay tests,
``top_relay_cols2048`` prints 35 cycles over 16 words (128 restarts),
``top_relay_bb144`` 31 over 8 words, ``dir_relay_equal_weight`` 31 over 1
word and ``top_spec_relay_small_windows`` 31 over 3 words (160 restarts).

A leg that ends while the sweep before it still runs, or before that sweep's
weight is out, waits for both, so the relay always takes the weight of the
last leg-end sweep.

lbv_sol_store
~~~~~~~~~~~~~

Four buffers of ``SlotWords`` words of 128 bits, and with the relay built in a
fifth, the spare. A small table maps each of the four buffer numbers that the
scheduler and commit unit use to a physical buffer, and a swap exchanges the
spare with one entry. One write port (``eng_sol_wr_*``) and one read port
(``cmt_sol_rd_en``, ``cmt_sol_rd_buf``, ``cmt_sol_rd_word``, then
``sol_cmt_rd_bits`` one cycle later). The scheduler owns the buffer states.

lbv_commit
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``sch_cmt_start_*``, ``cmt_sch_done``
     - in/out
     -
     - commit a window
   * - ``regs_cmt_cfg``, ``regs_cmt_tmpl``, ``regs_cmt_corr_out``
     - in
     -
     - configuration
   * - ``regs_all_tbl_*``
     - in
     - ``tbl_wr_t``
     - column commit entries, observable and boundary lists
   * - ``cmt_sol_rd_*``, ``sol_cmt_rd_bits``
     - out/in
     -
     - solution reads
   * - ``cmt_ing_carry_*``
     - out
     - ``carry_t``
     - carries: zero or more beats with ``done`` clear, then one with ``done`` set
   * - ``m_axis_res_*``
     - out
     -
     - result packets
   * - ``cmt_regs_events``, ``cmt_regs_parity_count``
     - out
     - ``events_t``, 2
     - result sent, parity errors of one cycle (the first in table order 3, 4,
       5 in the event)

The commit unit sends the carry before the result packet, and only for a
window that does not end its experiment and was not aborted. The first beat
is formed in the cycle the column walk ends. The last beat with bits also
carries ``done``, and a beat with ``done`` alone is sent only when the carry
has no bits. The column walk ends before the header is formed, and it waits
for its last parity report, so a bad word in tables 3 to 5 always reaches the
header's ``parity_error``.

Every output of the unit comes from a register, because its ports have only
part of the cycle in the layout constraints. The solution read is registered,
so its data returns two cycles after the walk's fetch, and the walk's word
queue holds four words. Result beats leave through a queue of two, so that
``m_axis_res_tready`` moves only its read side, and a beat is formed while
the queue has room. ``cmt_sch_done`` follows the cycle in which the last
result beat is taken at the port, and ``sch_cmt_start_ready`` is registered
as the unit enters idle, so the next window's walk and its carry wait for
that beat too.

lbv_regs
~~~~~~~~

AXI4-Lite subordinate with the register map of the interface specification.
It holds the per-context configuration (``ctx_cfg_t``), ``alpha``, ``beta``,
``corr_out``, ``struct_update``, the relay settings, ``PWL_SHIFT``, the
counters and the interrupt status, and drives ``irq``. The table window and
the descriptor queue are units of their own inside it. A write reaches every
unit in the cycle after both its address and data are taken, and a read of
``DESC_DONE`` removes its completion in the cycle the read data is latched.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``s_axil_*``, ``irq``
     - in/out
     -
     - registers and interrupt
   * - ``regs_all_cfg``, ``regs_all_tmpl``, ``regs_eng_*``, ``regs_cmt_corr_out``,
       ``regs_pg_pwl_shift``
     - out
     -
     - configuration
   * - ``regs_all_tbl_valid``, ``regs_all_tbl``
     - out
     - ``tbl_wr_t``
     - table bus, up to four words a cycle from the DMA, one (lane 0) from
       the window
   * - ``regs_ing_abort``, ``regs_sch_abort``
     - out
     - ``[NumCtx]``
     - abort pulses
   * - ``regs_ing_tbl_bank``
     - out
     - ``[NumCtx]``
     - bank each context selects
   * - ``ing_regs_form_valid``, ``ing_regs_form_bank``
     - in
     - pulse, 1
     - a window took its sequence number and holds this bank
   * - ``sch_regs_win_done_valid``, ``sch_regs_win_done_bank``
     - in
     - pulse, 1
     - a window's result was sent and it lets go of this bank
   * - ``regs_sch_struct_req``, ``sch_regs_struct_grant``
     - out/in
     - level, level
     - structural update request and grant
   * - ``dq_dma_req_valid/ready``, ``dq_dma_req``
     - out/in
     - ``dma_req_t``
     - a checked load for the DMA
   * - ``dma_dq_done_valid``, ``dma_dq_done_error``
     - in
     - pulse, 1
     - the load ended, with or without a read error
   * - ``dma_tbl_valid/ready``, ``dma_tbl``
     - in/out
     - ``tbl_wr_t``
     - table words of the running load
   * - ``dma_regs_beat``
     - in
     - pulse
     - one ``m_axi`` read beat taken
   * - ``*_regs_events``, ``ing_regs_*``, ``*_parity_*``
     - in
     -
     - status, counter events and parity reports

``lbv_regs_tables`` holds the table window (``TBL_SEL``, ``TBL_ENTRY``,
``TBL_WORD``), the table bus register, the template directory, the bank each
context selects, the count of windows that hold each bank, the refusal rules
and ``TBL_ERR``. A bank is in use while an enabled context selects it or its
count is not zero. A load is checked with a release in the same cycle already
taken off the count, and a window write, decided a cycle after its handshake,
without it (see lbv_sched). The structural request is ``CTRL.struct_update``
or a running structural load, and writes see the grant only while the request
is up, so clearing the bit ends the grant in the next cycle. While a load runs
the bus takes only DMA words (``dma_tbl_ready`` is high for the whole load).
A refused word also drops the later words of its entry until word 0 is
written again or ``TBL_SEL`` or ``TBL_ENTRY`` is written, so a half-written
entry is never stored.

``lbv_desc_queue`` holds ``DESC0`` to ``DESC2``, a FIFO of 16 descriptors in
flops, the running descriptor and a FIFO of 16 completions. A descriptor
leaves the FIFO only when none runs and the completion FIFO has room. It is
checked in the next cycle: a swap updates the selections of its contexts at
the end of that cycle, and a load that passes goes to the DMA with its word
count (entries times words per entry) registered. The queue waits for the
DMA's done, and the completion enters its FIFO one cycle later. A banked load
that ends in error marks its bank failed, and a later load into the bank that
ends without one clears the mark.

lbv_dma
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``dq_dma_req_valid/ready``, ``dq_dma_req``
     - in
     - ``dma_req_t``
     - a load from the descriptor queue, already checked
   * - ``dma_dq_done_valid``, ``dma_dq_done_error``
     - out
     - pulse, 1
     - the load has ended, and whether a read error ended it
   * - ``dma_tbl_valid/ready``, ``dma_tbl``
     - out
     - ``tbl_wr_t``
     - table writes, one beat of up to four words per cycle
   * - ``dma_regs_beat``
     - out
     - pulse
     - one read data beat taken, for ``DMA_BEATS``
   * - ``m_axi_ar*``, ``m_axi_r*``
     - out/in
     - 128
     - AXI4 read channels

The DMA runs one load at a time, and can take the next request in the cycle of
the completion pulse. A load of N words reads ``ceil(N/4)`` beats from the
source address upward. Each beat becomes one table-bus write of four lanes,
word k of the beat in lane k, and the last beat of the load has only the load's
own words valid. The lane's entry and word follow from the words per entry
that the queue passes with the request.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - the request is taken and registered
   * - 1
     - the beat count, ``ceil(N/4)``, is computed into a register
   * - 2
     - the burst and write counters are loaded
   * - 3
     - the first burst is planned
   * - 4
     - the burst is issued, and ``arvalid`` is high from cycle 5

The beat counters are loaded from a register because synthesis built an adder
fed from the request ports, or sharing a counter's input with its decrement,
as one ripple chain behind the select. The two extra cycles are paid once per
load.

Bursts are INCR of 16-byte beats. A burst ends at the end of the load, at the
next 4 KB boundary or after 256 beats, whichever comes first. The length is
planned one cycle ahead of the issue from the registered address (256 minus
address bits 11:4, compared with the beats left). A burst counts as
outstanding from its issue until its last beat leaves the R register, and the
next one is issued when fewer than two are outstanding and the address slot is
empty. The slot is not refilled in the cycle of ``arready``, so each burst
costs one idle cycle on the address channel. That leaves the third burst of a
long load issued two cycles after the first one ends, while the second one's
256 beats are still due, so a subordinate without gaps streams the whole load
without one.

``rready`` is ``busy_q``, high for the whole load. The R channel goes into a
register straight from the ports (data, ``rlast`` and the error bit of
``rresp``), because the ports arrive a third of the cycle late. The only
logic behind the ports is the address valid and the two-bit burst count, which
an error beat uses to cancel an issue in its own cycle. From the R register a
beat goes through the lane step into the table-write register, so a beat taken
in cycle t is on ``dma_tbl`` in cycle t+2, and the completion pulse follows
the last write by one cycle (3 cycles after the last beat, against the bound
of 8).

The lane step works from the word of lane 0 of the beat. An entry of four
words or more ends at most once in a beat, at the lane whose distance to the
entry's last word matches, so the lanes are computed in parallel, with the
distances registered per load. Entries of one to three words end up to four
times in a beat, and their lanes come from a small table, registered per
load for every word of lane 0 beside the distances. The entry of each
lane is the current entry plus the entries ended in the lanes before it.

``lbv_regs_tables`` takes a DMA write in every cycle of a load
(``dma_tbl_ready`` is high for the whole load), so the DMA has no buffer and
``dma_tbl_ready`` is only checked, by an assertion in the checker.

On SLVERR or DECERR the errored beat and every later beat of the load are
dropped at the R register, so the words of the earlier beats are all written
and no other. No burst is issued from the cycle of the error beat on, the beats
still due on the outstanding bursts are taken with ``rready`` high, and the
completion reports the error once no burst is outstanding. A reset drops the
outstanding bursts with the rest of the state.

In the unit test a load of 4,096 beats with no gaps took 4,106 cycles from the
request to the completion, with a write in each of 4,096 consecutive cycles
(``make build/unit/pass.dma``).

Memories
--------

Every memory sits behind ``lbv_ram_1r1w`` or ``lbv_ram_1rw``. An array of up to
4,096 bits is built from flip-flops. With ``LBV_ASAP7_MACROS`` defined (the
synthesis and layout flow, file list ``rtl/lbv_asap7.f``) a larger array is
tiled from the platform's macros by ``lbv_ram_1r1w_macro`` and
``lbv_ram_1rw_macro``:

- 1R1W arrays use the 32 x 46, 64 x 64 or 128 x 64 register files, picked by
  depth, with the write mask held at all ones.
- 1RW arrays use the 64 x 256 or 256 x 256 RAMs, or the 2,048 x 39 RAM for deep
  narrow arrays.
- The wrapper holds the last word read, because a macro output is undefined
  after a cycle without a read.

The platform ships no simulation models of these macros, so ``dv/asap7`` holds
our own behavioural models. ``make macro-sim`` runs top-level tests on the
mapped build.

.. list-table::
   :header-rows: 1

   * - Memory
     - Full size
     - Wrapper
   * - posterior and tag
     - 128 x 160 x 11
     - ``lbv_ram_1r1w`` per bank
   * - memory value
     - 128 x 160 x 10
     - ``lbv_ram_1r1w`` per bank, relay builds only
   * - leg table
     - 2 x 5 x (32 x 25 + 9) bits
     - flops, because a leg reads all 128 gammas at once
   * - check state
     - 8 x 2 x 512 x 26
     - ``lbv_ram_1r1w`` per processor half, so that a short row writes its
       half without a read-modify-write
   * - graph records
     - 768 x (2585 + 81 parity)
     - one ``lbv_ram_1rw`` of whole records
   * - prior halves
     - 2 x 160 x 1024
     - ``lbv_ram_1rw_ports`` per half, written a whole word at a time
   * - solution store
     - 5 x 160 x 128 (4 without the relay)
     - ``lbv_ram_1r1w``
   * - detector rings
     - 8 x 128 x 64
     - ``lbv_ram_1r1w``
   * - mechanism lists
     - 32,768 x (40 + 2 parity)
     - ``lbv_ram_1rw_ports``, 16 lane RAMs by entry
   * - column commit, observable, boundary
     - 32,768 x 33, 4,096 x 7, 4,096 x 12
     - ``lbv_ram_1rw_ports``, four banks each by entry
   * - schedule table, directory
     - 65,536 x 25, 256 x 26
     - ``lbv_ram_1rw_ports`` for the table, in 32 fill banks so that one read
       gives 32 ion slots and one RAM per table bank in each; ``lbv_ram_1r1w``
       for the directory, in four banks by entry
   * - PWL and heating tables, slot scratch
     - 1,088 bits, 2,304 bits, 2 x 256 slots
     - flops, because 32 lookups and 64 mechanism reads happen per cycle

Macro mapping
~~~~~~~~~~~~~

The tiling above puts every array in register files or RAMs by its size alone,
which gave 1,873 macros at full size, most of them part empty. We map each
array over 4,096 bits by the way it is accessed:

- A table that is never read while it is written sits in single-port RAMs. The
  wrapper ``lbv_ram_1rw_ports`` offers a write port and a read port on one
  single-port RAM. The write takes the port, and its checker asserts that a
  read never meets a write.
- A deep array goes into the 2,048 x 39 RAM, and a wide one into the 256 x 256
  RAM, instead of into stacks of register files.
- Entries are packed several to a macro word only where every write covers
  the whole word (graph records, and prior words staged by group).
- Arrays that are read and written in the same cycles (the ring, the job
  queue, the check state, the solution buffers) keep 1R1W register files, one
  entry to a word. The engine's delay line is a chain of flop stages instead
  (see lbv_bp_engine_pipe above).

The table lists every array over 4,096 bits at full size. Fill is the array's
bits over the bits of its macros.

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Write
     - Read
     - Macro
     - Count
     - Fill
   * - schedule table (32 fill banks x 2 table banks x 2,048 x 25)
     - 3,276,800
     - table bus, into the bank named by the write
     - slot fill, the bank the job latched
     - 2,048 x 39 single-port, one per fill bank and table bank
     - 64
     - 64%
   * - mechanism lists (16 lanes x 2,048 x 42)
     - 1,376,256
     - table bus, structural
     - prior generator issue
     - 2,048 x 39 single-port, two side by side per lane
     - 32
     - 54%
   * - column commit (4 banks x 8,192 x 33)
     - 1,081,344
     - table bus, structural
     - commit walk
     - 2,048 x 39 single-port, four deep per bank
     - 16
     - 85%
   * - observables (4 banks x 1,024 x 7)
     - 28,672
     - table bus, structural
     - commit walk
     - 2,048 x 39 single-port, one per bank
     - 4
     - 9%
   * - boundaries (4 banks x 1,024 x 12)
     - 49,152
     - table bus, structural
     - commit walk
     - 2,048 x 39 single-port, one per bank
     - 4
     - 15%
   * - graph records (768 x 2,673)
     - 2,052,864
     - table bus, structural, a whole record at its last word
     - graph store issue
     - 256 x 256 single-port, one array of 11 columns by 3 rows
     - 33
     - 95%
   * - prior halves (2 x 160 x 1,024)
     - 327,680
     - prior generator, one group of 16 priors (128 bits) a cycle into its
       half, the eight groups of a word in eight cycles
     - engine load sweep, a whole word of the other half
     - 256 x 256 single-port, groups 0 to 6 staged in 896 flops and the word
       written with group 7
     - 8
     - 63%
   * - check state (8 processors x 2 halves x 512 x 26)
     - 212,992
     - processor at t+14
     - processor at t+4
     - 128 x 64 register file, four per array
     - 64
     - 41%
   * - solution buffers (5 x 160 x 128)
     - 102,400
     - engine sweep export
     - commit walk, another buffer at the same time
     - 128 x 64 register file
     - 20
     - 63%
   * - detector ring (1,024 x 64), carries (256 x 64), job information (1,024 x 40)
     - 122,880
     - ingest, every cycle
     - ingest and engine load, every cycle
     - 128 x 64 register file
     - 18
     - 83%
   * - scheduler jobs (32 x 355)
     - 11,360
     - ingest job push
     - scheduler pick
     - 32 x 46 register file
     - 8
     - 96%

That is 271 macros in place of 1,873. ``make synth`` on the sources at commit
77088d4 measured 316 macros with 547,727 square micrometres of macro area,
against 640,052 before, and that count held the 45 register files of the
engine's delay line, which are flops since. The schedule directory (3,328 bits), the
PWL and heating tables and the slot scratch stay flops.

How each single-port table keeps its read off its write:

- Schedule table. Its two table banks are separate RAMs. A load into a bank in
  use is refused whole, and a window holds its bank from its sequence number
  to its last result beat, so a fill never reads a bank that a load is
  writing. One host sequence is outside that rule: a context enabled while a
  load into its selected bank runs makes the bank in use mid-load. The fill
  therefore waits out every cycle in which the schedule path's registered
  table bus writes the schedule table in the bank it reads. A DMA load writes on every beat, so the fill
  waits until the load ends, and prior generation for every context waits
  with it. The fill then reads the words the load wrote. This is the same in
  the builds with and without the macros, because both use the same wrapper.
- Mechanism lists, column commit, observables, boundaries and graph records.
  They are written only under the structural grant, which rises once no
  window is in prior generation, decode or commit, and admission resumes only
  after the grant ends, once the last write of a structural load has left the
  table bus and the directory copy of the graph store's loader. The graph record pool already shares its port between the store
  of a record and issue.
- Prior halves. The scheduler alternates the half with every decode start, so
  a prior generation writes the half of the job two starts back, whose decode
  has ended, while the engine reads the other half.

We kept one check-state entry to a register-file word. Two entries to a word
under the write mask would let a read of one entry meet the write of the other
in the same word (a record of the other slot issued ten cycles after the last
record of a row), and the platform does not state what such a read returns.

A reset stops every write port at once, because the table bus valid (the
registered copies of the schedule path and the VNU's leg table included), the fill and the prior generator
stages are reset, and table contents are undefined
after a reset.
