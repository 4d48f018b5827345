Libreville-BPD interface specification
======================================

Libreville-BPD decodes sliding windows of syndrome rounds with layered
normalized-offset min-sum belief propagation. Measurement rounds enter on an
AXI4-Stream port, the block forms windows per context, decodes them on one
engine of 128 edges per cycle and sends one result packet per window. This
document fixes everything that can be seen at the ports and registers, and the
arithmetic that makes the reference model bit-exact. Names in ``code`` match
``lbv_pkg``.

Ports and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - core clock, 450 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_syn_tvalid/tready/tdata/tlast``
     - sub
     - 64
     - measurement rounds
   * - ``m_axis_res_tvalid/tready/tdata/tlast``
     - man
     - 64
     - result packets
   * - ``s_axil_*``
     - sub
     - 32
     - AXI4-Lite registers: ``awaddr[15:0]``, ``awvalid``, ``awready``,
       ``wdata[31:0]``, ``wstrb[3:0]``, ``wvalid``, ``wready``, ``bresp[1:0]``,
       ``bvalid``, ``bready``, ``araddr[15:0]``, ``arvalid``, ``arready``,
       ``rdata[31:0]``, ``rresp[1:0]``, ``rvalid``, ``rready``
   * - ``m_axi_*``
     - man
     - 128
     - AXI4 table loads, read channels only: ``araddr[31:0]``, ``arlen[7:0]``,
       ``arsize[2:0]``, ``arburst[1:0]``, ``arvalid``, ``arready``,
       ``rdata[127:0]``, ``rresp[1:0]``, ``rlast``, ``rvalid``, ``rready``
   * - ``irq``
     - out
     - 1
     - level interrupt

There is one clock and one reset domain. ``rst_n`` is released inside the
block through a two-flop synchronizer, so the block leaves reset on the second
rising edge of ``clk`` after ``rst_n`` rises. While the block is in reset every
``tvalid``, ``tready``, ``awready``, ``wready``, ``arready``, ``bvalid``,
``rvalid``, ``arvalid`` and ``irq`` output is low. The first cycle after the
synchronized release accepts transfers on every port. Reset clears every
context, queued window, carry, counter and register. Table contents are
undefined after a reset, so every table must be loaded again before a context
is enabled.

Measurement rounds
------------------

A round packet is one header beat followed by ``bpr = ceil(M/64)`` payload
beats, where M is the context's number of detectors per round. ``tlast`` is set
on the last payload beat and on no other beat.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``ctx``
     - context
   * - 3
     - ``first_round``
     - first round of an experiment
   * - 4
     - ``final_round``
     - last round of an experiment
   * - 7:5
     - reserved
     - ignored
   * - 15:8
     - ``sched``
     - schedule ID the trap controller ran for this round
   * - 31:16
     - ``round``
     - round number
   * - 63:32
     - reserved
     - ignored

Payload beat k carries measurement bits 64k to 64k+63, bit i of the round in
bit i mod 64. Bits at or above M in the last beat are ignored.

A context is closed after reset, after an error and after its final round. A
closed context accepts only a header with ``first_round`` set and round number
0. An open context accepts only the next round number (previous plus one,
modulo 2^16) without ``first_round``. A header with both flags set is a
one-round experiment.

The detector vector of round r is ``D[r] = m[r] xor m[r-1]``, with ``m[-1]``
taken as zero at the first round. A round is staged whole and only a clean
``tlast`` commits it to the context's detector ring, which holds 128 beats per
context. When a round does not fit in the ring, ``tready`` stays low until the
decode of an earlier window frees room. This blocks every context, because the
stream is shared. Up to two rounds and one header beyond a full ring may be
taken before ``tready`` falls. A new first round of a context may also be
held while two earlier experiments of that context are both unfinished. Its
header beat is taken, and ``tready`` stays low on its payload at most until
one of them has formed its last window and sent the results of the windows
before it. A result stream held by the host can therefore hold a third
experiment's first round.

Bad packets
~~~~~~~~~~~

A bad packet is dropped up to and including its ``tlast`` beat. It increments
``BAD_PACKETS``, sets ``IRQ_STATUS.ingest_error`` and records the cause in the
context's ``STATUS.last_error``.

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Effect on the context
   * - context disabled, or beyond the build's contexts
     - 1
     - none
   * - round out of sequence, or a first round whose number is not 0
     - 2
     - an open context is truncated and closed
   * - wrong length (``tlast`` early, or missing on the last payload beat)
     - 3
     - an open context is truncated and closed
   * - ``first_round`` on an open context, whatever its round number
     - 4
     - truncated and closed
   * - header without ``first_round`` on a closed context
     - 2
     - none

A header with ``tlast`` is code 3 only when no header rule (codes 1, 2 and 4)
applies. When ``tlast`` is missing on the last payload beat, the packet is
taken to end at the next beat that has ``tlast``. Truncation means that the
rounds received from the start of the next window (``k*C`` for the first
window k not yet formed) form one last window, committing all of them and
flagged ``truncated``. Where no such round exists, no window is formed. The
context then waits for a first-round header.

Windows
~~~~~~~

Each context has W rounds per window, C committed rounds per window, M
detectors per round and P issue phases, all from its registers. Window k of an
experiment starts at round ``s = k*C``. It is formed once rounds ``s`` to
``s+W-1`` are in the ring, and commits rounds ``s`` to ``s+C-1``. When round
``s+W-1`` is the final round, or the final round arrives earlier, the window
instead ends at the final round and commits every round it holds. At most W
rounds remain at that point, so there is exactly one last window.

Every window carries a window sequence number, counted per context from reset
over every window the context forms, and an experiment tag that increments
when a first-round packet commits. A window after the first of its
experiment waits for the carry of the window before it. Scheduling gives what
waits, and Carries when the carry is applied.

Scheduling
~~~~~~~~~~

A window's deadline is the value of a free-running 32-bit cycle count (0 at
reset, one more every cycle) in the cycle in which ``s_axis_syn`` accepts the
``tlast`` beat of the newest round the window holds, plus the context's
``BUDGET``, modulo 2^32. The deadlines of two windows therefore differ by the
cycles between their ``tlast`` beats plus the difference of their budgets,
however long either waits for prior generation.

The deadline of a window that yields an aborted result is not specified.
Such a window skips prior generation and decode, so its deadline only orders
it against the windows of other contexts, whose results are not ordered
between contexts.

Deadline a is earlier than b when ``(a - b) mod 2^32`` is at least 2^31, so two
deadlines are ordered correctly only while they differ by less than 2^31 cycles
(about 4.7 s). A window still waiting that long after its last ``tlast``, less
the difference of the budgets, is taken as due later than the other contexts'
fresh windows. The next window to enter prior generation is the
earliest-deadline window among the contexts' oldest waiting windows, ties going
to the lower context. When the deadlines of those windows do not all lie within
2^31 cycles of each other, no earliest deadline exists, and the pick among them
is free. A context's windows enter in their own order, so each context's results
keep their order. A window whose carry has not yet been applied goes after every
other context's oldest waiting window, and only the reading of the detectors of
its first three rounds waits for the carry. The order of results between
contexts follows from this rule but is timing-dependent, so the reference model
does not predict it.

Result packets
--------------

Every formed window yields exactly one result packet, and a context's results
leave in the order of its windows. The order of results between contexts is
free.

.. list-table:: Result header (beat 0)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``ctx``
     - context
   * - 3
     - ``converged``
     - the committed decisions satisfy every row: a leg converged and its
       solution was committed, or the post-processor solved the window
   * - 4
     - ``truncated``
     - last window of an experiment cut short by an error
   * - 5
     - ``aborted``
     - not decoded because of a host abort
   * - 6
     - ``graph_error``
     - the window's graph broke a rule of the graph format
   * - 7
     - ``parity_error``
     - a table word used by the window failed its parity check
   * - 15:8
     - ``iterations``
     - iterations run, over all legs
   * - 18:16
     - ``legs``
     - legs run
   * - 19
     - ``exp_last``
     - the window ends the experiment
   * - 25:20
     - ``commit``
     - rounds committed
   * - 26
     - ``osd``
     - the post-processor solved the window (``converged`` is set too)
   * - 27
     - ``osd_overflow``
     - the post-processor gave up past its column or row limit
   * - 28
     - ``osd_failed``
     - the post-processor found no solution
   * - 31:29
     - reserved
     - zero
   * - 47:32
     - ``first_round``
     - round number of the window's first round
   * - 63:48
     - ``win_seq``
     - window sequence number

Beat 1 holds the frame flips, bit o for observable o. When the correction
vector is built in and enabled (``CTRL.corr_out``), beats 2 onward hold the
hard decisions of the committed column slots, slot ``64k+i`` in bit i of beat
``k+2``, over ``128 * committed_words`` slots. ``tlast`` is on the final beat.
An aborted window has zero flips and no correction beats.

Decoding
--------

Graph of a window
~~~~~~~~~~~~~~~~~

Round j of a window (0 to n-1) has a position given by a start kind and an end
kind. The start kind is *experiment start* when j = 0 and the window holds the
experiment's first round, *window start* for other windows' round 0, and
*interior* otherwise. The end kind is *experiment end* when j = n-1 and the
window ends the experiment, *window end* for other windows' last round, and
*not last* otherwise. A window of one round has both. The position index is
``3*start + end + 9*(j mod 2)`` with start 0, 1, 2 for interior, window start,
experiment start and end 0, 1, 2 for not last, window end, experiment end. The
context's position map gives a template ``t[j]`` for each of the 18 indices.

The round parity is part of the index because a row of round j often touches
the same column of its own block and of block j-1 (a measurement error seen by
two rounds). With one template for both rounds the two columns would sit on
the same bank, which a record cannot hold. Separate templates for even and odd
rounds place them on different banks.

A template describes one round: its column block of ``words`` words (each word
is 128 column slots, one per bank), its rows as cycle records, the check-state
words it uses per processor, and its column entries. The window places block j
at base word ``base[j] = words(t[0]) + ... + words(t[j-1])``, so column slot
``(base[j] + w) * 128 + b`` is word w, bank b of block j. The check-state base
of round j, ``cs_base[j]``, is the sum of ``cs_words`` over the earlier rounds
in the same way.

A record entry for bank b holds a valid bit, a round back-offset o (0 to 3) and
a word w. In a record of round j it names slot ``(base[j-o] + w) * 128 + b``.

Issue order
~~~~~~~~~~~

A template's records are grouped: a group is one record, or two records when
the first has ``group_last`` clear. One iteration runs P phases in order. Phase
p takes the rounds j with ``j mod P = p`` in ascending order and issues one
group from each in turn, skipping rounds whose groups have run out, until all
of them have run out. Every group of every round is therefore issued once per
iteration. The result of a decode equals processing the groups one after
another in this order, each group's rows as one step, because the hardware
delays any read of a column with an earlier write still in flight.

Graph errors
~~~~~~~~~~~~

The window is flagged ``graph_error`` and decode stops before the offending
group issues when a group:

- names a block before the window (``j - o < 0``) or a word outside its block;
- names the same slot in both of its records;
- has a valid half whose check-state slot is at or beyond the ``cs_words`` of
  its own round's template;
- would need a second record beyond the end of its template.

When the blocks of all rounds need more words than the build holds, the
check-state words of all rounds (the sum of their templates' ``cs_words``)
exceed a processor's capacity, a template's records lie beyond the record pool,
or the window needs more than 64 detector beats, the window is flagged
``graph_error`` before decode and not decoded. A processor holds 512 check-state
words and the record pool 768 records at full size. Test builds scale both
(``CsWords`` and ``NumRecords``), never the lane structure. With the sum within
the capacity, round j uses only the words ``cs_base[j]`` to
``cs_base[j] + cs_words(t[j]) - 1``, so no two rounds share a check-state word.
Because ``cs_words`` is a 9-bit field, one round uses at most 511 words per
processor, and only a window of two or more rounds can use all 512. A stopped or
undecoded window still yields its result, with ``converged`` clear and the hard
decisions as they stand (all zero for an undecoded one, which also reports zero
iterations and legs). A graph that breaks a compiler rule other than these (a
row half whose ``first`` and ``last`` do not pair up, a check-state word named
by two rows of a processor in one template other than the two rows of a pair, a
row whose two records name different words or different detectors, a valid
bank entry on a lane no row covers, a detector index at or above M) has no
defined decoding result, but still yields exactly one result packet.

``IRQ_STATUS.graph_error`` is set when a window is flagged ``graph_error``,
whether before decode or when the engine stops it. It stays set when a host
abort then gives the window an aborted result.

Numbers
~~~~~~~

LLRs, priors and check messages are signed 8-bit values with 3 fraction bits,
saturated to [-127, 127]. Posteriors are signed 10-bit values with 3 fraction
bits, saturated to [-511, 511]. ``sat8`` and ``sat10`` below clamp to those
ranges. A table LLR of -128 is read as -127. A positive LLR favours "no
error", and the hard decision of a posterior P is 1 when P < 0.

Row update
~~~~~~~~~~

A row has edges e = 0 to d-1 in lane order: for a row of up to 16 edges the
lanes of its processor in its record, for a row of up to 32 edges lanes 0 to
15 of the first record then lanes 0 to 15 of the second, and for a short row
the eight lanes of its half (lanes 8h to 8h+7 become edges 0 to 7). A lane
whose bank entry is invalid is not an edge of the row and takes no part in the
rules below.

The check state of a row holds ``n1``, ``n2`` (normalized magnitudes, 0 to
127), ``idx``, a sign bit per edge and the syndrome bit ``syn``. For edge e:

- ``R_old = 0`` in the first iteration of a leg; otherwise its magnitude is
  ``n2`` when ``e = idx`` and ``n1`` otherwise, and it is negative when
  ``syn xor S_old xor sign_old[e]`` is 1, where ``S_old`` is the parity of all
  stored edge signs.
- ``Q[e] = sat10(P'[e] - R_old[e])`` and ``q[e] = sat8(Q[e])``.
- ``sign[e]`` is 1 when ``q[e] < 0``, and ``a[e] = |q[e]|``.

Then ``min1`` is the smallest ``a[e]``, ``idx`` the lowest e that holds it, and
``min2`` the smallest ``a[e]`` over the other edges (127 for a row of one
edge). With ``alpha`` (5 bits, 4 fraction bits) and ``beta`` (4 bits, LSBs)
from ``ALPHA_BETA``, ``norm(m) = min(127, max(0, floor(alpha*m/16) - beta))``,
``n1 = norm(min1)`` and ``n2 = norm(min2)``. The syndrome bit comes from the
window's detector vector in every iteration. With ``S`` the parity of ``syn``
and all ``sign[e]``, the new
message ``R_new[e]`` has magnitude ``n2`` when ``e = idx`` and ``n1`` otherwise,
and is negative when ``S xor sign[e]`` is 1. Each edge's posterior becomes
``P_new[e] = sat10(Q[e] + R_new[e])``, and the new check state is ``n1``,
``n2``, ``idx``, ``sign[]``, ``syn``.

The row is *satisfied* when the parity of ``syn`` and the hard decisions of its
columns as stored (before the memory term) is even, and it *flips* when any of
its columns' new hard decision differs from the stored one.

Memory term
~~~~~~~~~~~

Every slot holds P, a memory value M and an iteration tag. In a build
without the relay controller there is no memory term and ``P' = P`` on every
read. Otherwise, with ``gamma``
(signed 6-bit, 5 fraction bits) taken from the running leg's table entry for
the slot's bank, the first read of a slot in an iteration other than a leg's
first forms ``g = floor(gamma * P / 32)``, sets ``P' = sat10(P - M + g)`` and
``M = g``. Other reads use ``P' = P``. At a window start every slot is loaded
with ``P = prior``, ``M = 0``. When the relay controller is built in, a
restart loads ``P = sat10(prior + g)`` and ``M = g`` with g formed from the new
leg's gamma and the P that the previous leg ended with.

Convergence
~~~~~~~~~~~

Rows are credited in issue order: within a record processors 0 to 7, and
within a processor half 0 before half 1. A row of two records is credited with
the second record. A count starts at 0 with each leg. A credited row that was
satisfied and did not flip adds one (the count saturates at the window's row
count); any other row resets it to 0. At the end of each group, when the count
equals the window's row count (the sum of the ``rows`` fields of its rounds'
templates), the leg has converged: no later group's result
is kept, and the hard decisions at that point are the leg's solution. Every
row has then been checked against exactly those decisions, so H e equals the
window's syndrome. A leg that has not converged by the end of its iteration
limit ends there. ``iterations`` counts each iteration that issued at least one
group whose result was kept.

Legs and the committed solution
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the relay controller, or with ``RELAY.enable`` clear, a window runs one
leg with the context's iteration limit (and, with the relay built, gamma from
leg table entry 0). Its hard decisions are committed
whether or not it converged, and ``converged`` reports which.

When the relay controller is built in and enabled, legs 1 to ``RELAY.legs`` run
in turn after leg 0, with their own gamma and iteration limits from the leg
table, each restarting from the previous leg's posteriors, until
``RELAY.solutions`` converged legs have been found (leg 0 counts) or the legs
run out. ``RELAY.legs`` above 4 is taken as 4 and ``RELAY.solutions`` of 0 as 1.
The weight of a converged leg's solution is the sum of the priors of the slots
whose decision is 1 (a signed sum, held in 24 bits, which the sizes keep from
overflowing). The lightest converged solution is committed, the earliest on a
tie. If no leg converged, the last leg's decisions are committed and
``converged`` is clear. A leg with an iteration limit of 0 runs no iteration but
counts in ``legs``. A graph error in any leg ends the window there: no later leg
runs, and the stopped leg's decisions are committed with ``converged`` clear,
even when an earlier leg converged. The ``iterations`` field holds the count
over all legs modulo 256.

With the relay controller built in, every leg reads all 32 gamma words of its
leg table entry, and legs 1 and above also read word 32. A bad word flags the
window with ``parity_error`` and the decode goes on.

Post-processor
~~~~~~~~~~~~~~

The post-processor solves the unsatisfied rows that BP leaves, by ordered
statistics of order zero (OSD-0): the columns around the unsatisfied rows are
ordered by reliability, the least reliable linearly independent ones form the
pivot set, and only pivot columns may change. Every other column keeps its BP
hard decision. It is built in every build and enabled by ``OSD.enable``;
``OSD`` is sampled at the start of each window's decode, like ``RELAY``.

*When it runs.* With ``OSD.enable`` set, a window runs the post-processor when
its last leg has ended, no leg converged (with the relay controller: no
converged solution is held), no graph error stopped it and it was decoded (not
aborted or undecoded). It runs between the last leg and the export, on the
hard decisions that the last leg left, which are the ones committed without
it. ``iterations`` and ``legs`` are not changed by it.

*Passes.* A pass takes every group of the window once, in the issue order of
one iteration, as the first iteration of a leg: no memory term, and each row's
syndrome bit from the window's detector vector. A pass changes no posterior
value and no check state that a later step reads. Each row gets its *residual*:
the parity of its syndrome bit and the hard decisions of its columns as they
stand. Every slot of the window starts the post-processor *unmarked*. A pass
reads each slot as it stands after every earlier row of the pass (as a BP
iteration does), so a mark made by a row is seen by later rows of the same pass.

*Sequence.*

#. Mark pass: every row whose residual is 1 marks each of its unmarked columns
   with generation 0 and the reliability ``min(|P|, 255)`` of its posterior P.
   If no row has residual 1, the window is reported converged with ``osd`` and
   no column changes (step 2 onward does not run).
#. Index walk 0: the window's column slots are taken in slot order (word by
   word, bank 0 to 127 within a word), and each slot marked with generation 0
   gets the next index, from 0. A 129th slot ends the post-processor with
   ``osd_overflow``.
#. Gather 0: the *system* is made of every row that reads at least one indexed
   column, in the order rows are credited (see Convergence: records in issue
   order, processors 0 to 7, half 0 before half 1, a row of two records with
   its second record). The system's row i holds the set of indexed columns that
   row reads and its residual. A 257th row ends the post-processor with
   ``osd_overflow``.
#. Solve (below). A consistent system goes to the flip.
#. An inconsistent system ends the post-processor with ``osd_failed`` unless
   ``OSD.grow`` is set. With it set: a grow pass, in which every row that reads
   a column marked with generation 0 marks each of its unmarked columns with
   generation 1 and its reliability (a column marked with generation 1
   earlier in this pass does not count as generation 0); index walk 1, as
   walk 0 for the slots marked
   with generation 1, with indices from the number of generation-0 columns on
   (past index 127: ``osd_overflow``); gather 1, which makes the system anew
   from all indexed columns as gather 0 does (past 256 rows: ``osd_overflow``);
   and the solve of that system. If it is inconsistent the post-processor
   ends with ``osd_failed``.

*Solve.* The system's columns are taken in order of ascending reliability,
ties by ascending index. Gauss-Jordan elimination over GF(2), with the
residuals as right-hand side, takes one column per step: the column's pivot is
the lowest-numbered row not yet a pivot that has a 1 in the column, and every
other row (pivots included) with a 1 in the column is replaced by its sum with
the pivot row, residual included. A column with no such row has no pivot. The
system is consistent when every row that is not a pivot ends with residual 0.
The solution flips each column whose pivot row ends with residual 1; no other
column changes.

*Result.* A solved window flips the hard decisions of its solution's columns
and is reported converged with ``osd`` set. Every row of the window then holds
``H e = s``: rows of the system by the solve, other rows because they read no
changed column. A window that ends with ``osd_overflow`` or ``osd_failed`` is
committed with the last leg's hard decisions, unchanged, and ``converged``
clear. Exactly one of ``osd``, ``osd_overflow`` and ``osd_failed`` is set on a
window that ran the post-processor, and none on any other window.

*Counters.* ``OSD_WINDOWS`` counts windows that ran the post-processor,
``OSD_SOLVED``, ``OSD_OVERFLOW`` and ``OSD_FAILED`` its three outcomes, all
counted when the window's decode ends (with ``WINDOWS``). ``OSD_CYCLES`` counts
the engine's cycles from the end of the last leg to the start of the export.
Passes count in no other counter: not in ``RECORDS``, ``EDGES``, ``STALLS``,
``ITERATIONS``, ``DECODE_CYCLES`` or the idle counters, and the engine is not
idle while the post-processor runs.

*Errors and requests while it runs.* A parity error in a graph record read by
a pass flags the window with ``parity_error``, and the post-processor goes on
with the record as read. A record that, as read, breaks a rule of Graph errors
stops the pass there: the post-processor ends with ``osd_failed``, the window
is flagged ``graph_error`` and is committed with the last leg's decisions. A
host abort does not stop it: the window was offered to the engine before, so it
yields its normal result (see Host abort). A structural update request waits
for the window, as for any started window. Reset ends it with everything else.
A row of no edges whose syndrome bit is 1 breaks a compiler rule and has no
defined post-processor result.

*Limits.* 128 indexed columns and 256 system rows per window, over both
generations.

Priors
------

A template lists for each of its column slots up to four mechanisms, merged in
list order with box-plus. A slot with no mechanism gets the prior +127.

.. list-table:: Mechanisms
   :header-rows: 1

   * - Kind
     - Code
     - LLR
   * - none
     - 0
     - skipped
   * - static
     - 1
     - ``arg`` as a signed LLR
   * - idle
     - 2
     - PWL table at the idle ticks of ion slot ``arg``
   * - transport
     - 3
     - heating table at the transport count of ion slot ``arg``

``boxplus(a, b)``: with ``s`` the product of the signs (zero counts as
positive), ``m = min(|a|, |b|)`` and
``t = m + corr(|a| + |b|) - corr(||a| - |b||)``, the
result is ``sat8(s * max(0, t))``. ``corr(x) = CORR[min(floor(x/4), 7)]`` with
``CORR = {5, 3, 2, 1, 1, 0, 0, 0}``, which is ``8 ln(1 + exp(-x/8))`` sampled at
the middle of each step of four LSBs and rounded.

The idle LLR of an ion slot uses the round's schedule entry (idle ticks
``T``, transport count ``K``). With ``S = PWL_SHIFT`` and ``k = T >> S``: when
``k > 63`` the LLR is ``sat8(llr[63] + slope[63])``; otherwise it is
``sat8(llr[k] + floor(slope[k] * (T mod 2^S) / 2^S))``. The transport LLR is
``heat[min(K, 255)]``. When the heating term is left out of the build,
transport mechanisms are skipped.

Each round of a window takes its schedule from its own header's ``sched``, so
the schedule ID may change inside a window.

Carries
-------

A window that does not end its experiment returns a carry. For each committed
round j (j < c) and each column slot of block j whose committed decision is 1,
every entry (delta, det) of the slot's boundary list with ``j + delta >= c``
toggles detector det of round ``s + j + delta``. The toggles are applied to
those rounds' detector vectors before any window that contains them is decoded,
whether the round arrives before or after the carry. Carries of a window are
tagged with its experiment and applied only to that experiment's rounds. A carry
that arrives after its experiment was aborted, or after a newer experiment
started, is discarded unless a window of its own experiment still waits for it.
Toggles aimed at rounds that no window will hold are discarded. A truncated last
window receives the carry of the window before it like any other window.

Windows are committed one at a time, each carry before its result packet, so a
held ``m_axis_res`` also holds the carries of later windows. The column walk of
a commit takes about one cycle for each committed solution word and one more
for each committed decision of 1. The observable and boundary lists of such a
column are walked side by side, one entry of each per cycle, and the boundary
list only when the window returns a carry. Each carry beat with bits then takes
about two cycles. A context's next window waits for its carry, so the engine
waits for carries (``IDLE_CARRY``) once a context's commits outlast the decodes
that run before its next window.

Host abort
----------

Writing 1 to a context's ``CMD.abort`` closes the context at once. Buffered
rounds that do not yet form a window are discarded, and so is a round of the
context still being received, at its ``tlast``. Such a round counts as a bad
packet only when it breaks a packet rule of its own (a wrong length, for
example), and it then closes nothing. Each formed window that has
not yet sent its result still sends exactly one: its normal result when its
decode had been offered to the engine before the abort, otherwise a result
flagged ``aborted``. A window whose decode was offered before its detectors
were read also yields an aborted result when the abort comes before the last
of them is read.
A round beat taken in the same cycle as a write that closes its context
(``CMD.abort``, or a ``CFG0`` write that clears a set enable) is taken before
the write. A write is taken in the cycle of the later of its address and
data. A header taken in that cycle belongs to the closed experiment, and a
round whose ``tlast`` is taken in that cycle completes. It forms its window
if it completes one, and that window then yields an aborted result like any
other window queued at the abort. From the cycle after a ``CMD.abort`` write
``s_axis_syn_tready`` stays low for at least three cycles, until the context
is closed, and a first round taken after that opens the next experiment.
After enable is cleared, a round of the context is a bad packet (context
disabled) until enable is set again.
The order of a context's results is kept, so once one window is reported
aborted every later window of that context is too. An aborted result keeps the
window's ``ctx``, ``truncated``, ``exp_last``, ``commit``, ``first_round`` and
``win_seq``. Its other header fields and its flips are zero, and it has no
correction beats.

Tables
------

Tables are written one 32-bit word at a time through the indirect window, and up
to four words in a cycle (one ``m_axi`` beat) by the DMA. Every table entry is a
fixed number of words, written in order from word 0; the entry is stored when
its last word arrives, and a write to word 0 restarts the entry. A write with an
unknown table id or a word index beyond the entry is ignored, and ``TBL_WORD``
and ``TBL_ENTRY`` do not move. Each stored word keeps an even-parity bit made on
the write. The template directory is held in flops and never raises a parity
error. A read that finds bad parity reports the table and entry in ``TBL_ERR``,
sets ``IRQ_STATUS.parity_error`` and flags the window that used the word with
``parity_error``.

A unit reads only the table words that its result depends on under this
specification, so a bad word elsewhere never raises an error, with one
exception. For each round of a window whose template has at least one word,
the prior generator reads the schedule directory entry and the schedule, PWL
and heating words of every ion slot of the round's schedule, and reports a bad
one in ``TBL_ERR`` whether or not a mechanism of the window uses that slot. A
round whose template has no words has no priors, and none of these words is
read for it, its directory entry included. Of the prior generator's reads, the
window's ``parity_error`` flag follows only the mechanism list entries and the
slots that their mechanisms use.

When the blocks of a window need more words than the build holds, the prior
generator writes only words 0 to SW-1, where SW is the build's column slot
words (``BUILD``), and reads only their mechanism list entries. It reads the
directory entry and the schedule, PWL and heating words of a round j that has
words only when j is 0 or ``base[j-1]`` is less than SW. Rounds without words
and rounds that repeat the schedule of the round before do not widen this
bound. Such a window is flagged ``graph_error`` and not decoded (see Graph
errors). Its ``parity_error`` flag is set when one of these mechanism list
entries, or a slot that one of their mechanisms uses, is bad. A window
flagged ``graph_error`` before decode for any other reason (check-state
words, records or detector beats) has its priors generated as if it were
decoded, with the reads and the ``parity_error`` flag above. The engine and
the commit read none of the words of a window flagged before decode.

A window that is aborted before its prior generation reads no table word, and
one aborted after it but before its decode reads none of the engine's and the
commit's tables. An abort never cuts a prior generation short, so a window
aborted during it makes all of the reads above. A graph error stops the reads of
the engine before the offending group. The count in ``TBL_ERR`` grows by one for
each window, table and reading unit in which the window reads at least one bad
word, however many reads that takes. When several such first errors meet in one
cycle, every one of them counts, and ``TBL_ERR`` keeps the first in the order
engine, commit, prior generator, and within the prior generator in the order
mechanism list, schedule directory, schedule table, PWL table, heating table,
and within commit in table order.

.. list-table::
   :header-rows: 1

   * - Id
     - Table
     - Entries (full size)
     - Words per entry
   * - 0
     - graph records
     - 768
     - 81
   * - 1
     - template directory
     - 16
     - 2
   * - 2
     - mechanism lists
     - 32,768 column slots
     - 2
   * - 3
     - column commit entries
     - 32,768 column slots
     - 1
   * - 4
     - observable list
     - 4,096
     - 1
   * - 5
     - boundary list
     - 4,096
     - 1
   * - 6
     - leg table
     - 5
     - 33
   * - 7
     - schedule table
     - 65,536
     - 1
   * - 8
     - schedule directory
     - 256
     - 1
   * - 9
     - PWL table
     - 64
     - 1
   * - 10
     - heating table
     - 256
     - 1

Tables 6 and 10 exist in every build. Without the relay controller or the
heating term they are written as usual and never read.

An entry's bits are numbered from bit 0 of word 0 upward, bit i in word
``i / 32``, bit ``i mod 32``. Unused high bits of the last word are written as
zero.

Graph record (table 0)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 11b+7 : 11b
     - bank b word (b = 0 to 127)
   * - 11b+9 : 11b+8
     - bank b round back-offset
   * - 11b+10
     - bank b valid
   * - 1408 + 64s + i
     - Benes switch i of stage s (s = 0 to 12, i = 0 to 63), 1 = crossed
   * - 2240 + 43k + 21h + 8 : 2240 + 43k + 21h
     - processor k, half h: detector index inside the round
   * - 2240 + 43k + 21h + 17 : 2240 + 43k + 21h + 9
     - processor k, half h: check-state word inside the template
   * - 2240 + 43k + 21h + 18
     - processor k, half h: last record of the row
   * - 2240 + 43k + 21h + 19
     - processor k, half h: first record of the row
   * - 2240 + 43k + 21h + 20
     - processor k, half h: valid
   * - 2240 + 43k + 42
     - processor k carries two short rows
   * - 2584
     - ``group_last``

Processor k receives lanes 16k to 16k+15. When its pair bit is clear it
carries one row described by half 0, and half 1 must be invalid. When the pair
bit is set, half h is a row of up to 8 edges on lanes 16k+8h to 16k+8h+7, both
halves use the same check-state word, and both have first and last set. A row
of 17 to 32 edges occupies processor k in both records of a group, with first
set in the first and last set in the second, and the same check-state word.

The Benes network routes bank b to a lane. It is defined recursively on N
ports (N = 128, 64, ..., 2). The first stage has switches i = 0 to N/2-1 on
ports 2i and 2i+1. A switch that is not crossed sends port 2i to its upper
output and 2i+1 to its lower output; a crossed one swaps them. Upper output i
feeds port i of the upper sub-network and lower output i feeds port i of the
lower one. The last stage has switch i taking output i of the upper
sub-network (to port 2i when not crossed) and output i of the lower one (to
port 2i+1). A two-port network is one switch. Stage s of the whole network
holds the switches of recursion depth s for s < 6, of depth 12 - s for s > 6,
and the two-port networks for s = 6. Within a stage, switch number i is
``u * (64 >> depth) + local``, where ``u`` is the sub-network's number (its
upper/lower choices from the top, the first choice as the most significant
bit, upper = 0) and ``local`` the switch inside it. The write path uses the
same network in reverse, lanes to banks, with the same control.

Template directory (table 1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ``rec_base``
     - first record
   * - 19:10
     - ``rec_count``
     - records
   * - 27:20
     - ``words``
     - column block size in words
   * - 39:28
     - ``rows``
     - rows
   * - 48:40
     - ``cs_words``
     - check-state words per processor
   * - 63:49
     - ``col_base``
     - first column entry in tables 2 and 3, a multiple of 128

Mechanism lists and column commit entries (tables 2 and 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Column slot (w, b) of template t uses entry ``col_base(t) + 128 w + b`` of
both tables. A mechanism entry holds four mechanisms of 10 bits, mechanism i
in bits ``10i+9 : 10i`` as kind (bits 9:8) and ``arg`` (bits 7:0); mechanism 0
is merged first. A column commit entry holds ``obs_start`` (11:0),
``obs_count`` (15:12), ``bnd_start`` (27:16) and ``bnd_count`` (31:28): the
column's observables are entries ``obs_start`` onward of table 4, and its
boundary entries are entries ``bnd_start`` onward of table 5. An observable
entry holds the observable index in bits 5:0. A boundary entry holds a
detector index inside its round in bits 8:0 and delta (1 to 3) in bits 10:9.

Leg table (table 6)
~~~~~~~~~~~~~~~~~~~

Entry l describes leg l. Word k (0 to 31) holds gamma for banks 4k to 4k+3,
bank 4k+i in bits ``8i+5 : 8i``. Word 32 holds the leg's iteration limit in bits
7:0, used for legs 1 and above.

Schedule tables (tables 7 to 10)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A schedule table entry holds idle ticks (15:0) and transport count (23:16) of
one ion slot. Directory entry s holds the schedule's first entry (15:0) and its
number of ion slots (24:16); ion slot i of schedule s is entry ``first + i``,
taken modulo the table size, and a slot at or beyond the count reads as zero
ticks and zero transports. A schedule ID is taken modulo the directory size. A
PWL entry holds ``llr`` (7:0) and ``slope`` (15:8), both signed, and ``slope``
is used as stored, -128 included. A heating entry holds its LLR in bits 7:0.

Table banks
~~~~~~~~~~~

The schedule table, its directory, the PWL and heating tables and the leg
table are banked: each has bank 0 and bank 1, and a write names its bank
(``TBL_SEL.bank``, or the descriptor's bank). Each context selects one bank for
all five tables (``TBLBANK``), bank 0 after reset. A window latches its
context's selection in the cycle its window sequence number is assigned, and
uses that bank for its whole life: prior generation, every relay leg and
commit. A window formed in the same cycle as a swap takes the old selection.

A swap is a descriptor (see Descriptor queue). It names a set of contexts and a
bank, and runs in queue order behind the loads pushed before it. When it runs,
each named context selects the bank from the next cycle on, so every window
formed afterwards uses it and every window formed before keeps its own. A
swap is refused when a load into its bank ended in error after the last load
into that bank that completed without one. A swap is never held pending, so
it never keeps a bank in use.

A bank is in use while an enabled context selects it or a window holds it. A
window holds its bank from the cycle its sequence number is assigned until the
last beat of its result is sent (an aborted window included). A load into a
bank in use is refused whole before any of its words is written, with
``IRQ_STATUS.table_refused``. A context therefore keeps its complete old
tables until its own swap. The usual table rewrite under traffic is: load the
bank that no context selects, then swap the contexts to it.

The check is made when a load starts. A context enabled (``CFG0.enable``)
while a load into its selected bank runs makes that bank in use mid-load, and
the load goes on. The slot fill of a window on that bank then waits in every
cycle in which the load writes the schedule table of that bank, and reads the
words written. Prior generation serves one window at a time, so every context
waits with it.

Structural updates
~~~~~~~~~~~~~~~~~~

The graph records, template directory, mechanism lists, column commit entries
and observable and boundary lists are structural and have one bank, so the
bank bit of a write or load into one of them is ignored. They are written
only while the structural update is granted. The host sets
``CTRL.struct_update`` to request it. The scheduler then starts no new window
(no prior generation, decode or commit of a window that had not started), the
windows already started run to their results, and ``GSTATUS.struct_grant``
rises once none is left in prior generation, decode or commit. Clearing
``CTRL.struct_update`` ends the grant in the next cycle, unless a load into a
structural table is running, in which case the grant ends when that load
ends. Admission then resumes. A structural load still waiting in the
descriptor queue starts after the grant has ended and is refused.

While the update is requested the ingest goes on accepting rounds and forming
windows, which wait in the scheduler's queue. Once the ring is full,
``tready`` falls as usual. A structural write outside the grant is refused
whole with ``IRQ_STATUS.table_refused``: a window write is dropped, and a
descriptor load is refused before any word is written.

Writes that are refused
~~~~~~~~~~~~~~~~~~~~~~~

A ``TBL_DATA`` write is dropped, with ``IRQ_STATUS.table_refused``, when it
targets a banked table's bank in use, a structural table outside the grant, or
any table while a descriptor load runs (the DMA owns the table bus for the
whole load). ``TBL_WORD`` and ``TBL_ENTRY`` still advance as for a write that
is taken, so a host sequence stays aligned. The entry being staged is not
stored, because its words did not all arrive.

Registers
---------

All registers are 32 bits. Unlisted addresses read as zero and ignore writes.
Reserved bits read as zero, write-only registers read as zero, and the low two
address bits and ``wstrb`` are ignored. Every response is OKAY. The context
registers of contexts the build does not have read as zero and ignore writes.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C425044
     -
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - 0 relay, 1 heating, 2 correction vector, 3 post-processor (always 1), 7:4 contexts - 1, 23:8 column slot words
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - 0 ``corr_out``, 1 ``struct_update``
   * - 0x00C
     - ``ALPHA_BETA``
     - RW
     - 0x0000000C
     - 4:0 alpha, 11:8 beta
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ingest_error, 1 parity_error, 2 graph_error, 3 table_refused, 4 config_refused, 5 dma_error, 6 desc_done, 7 desc_full
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x018
     - ``RELAY``
     - RW
     - 0x00000114
     - 2:0 legs after leg 0 (0 to 4), 6:4 solutions wanted (1 to 5), 8 enable
   * - 0x01C
     - ``PWL_SHIFT``
     - RW
     - 0
     - 3:0 S
   * - 0x020
     - ``TBL_SEL``
     - RW
     - 0
     - 4:0 table id, 8 bank
   * - 0x024
     - ``TBL_ENTRY``
     - RW
     - 0
     - 15:0 entry
   * - 0x028
     - ``TBL_WORD``
     - RW
     - 0
     - 6:0 word inside the entry
   * - 0x02C
     - ``TBL_DATA``
     - WO
     -
     - writes the word; then ``TBL_WORD`` increments, and after the last word of an entry it returns to 0 and ``TBL_ENTRY`` increments
   * - 0x030
     - ``TBL_ERR``
     - RO
     - 0
     - 4:0 table, 15:8 count (saturating), 31:16 entry of the first error since the count was cleared; a write clears it
   * - 0x034
     - ``GSTATUS``
     - RO
     - 0
     - 0 ``struct_grant``, 1 a descriptor runs, 12:8 descriptors waiting (0 to 16), 20:16 completions waiting (0 to 16)
   * - 0x038
     - ``VERSION``
     - RO
     - 0x00010100
     - 7:0 patch, 15:8 minor, 23:16 major (release 1.1.0)
   * - 0x03C
     - ``OSD``
     - RW
     - 0
     - 0 enable, 1 grow (see Post-processor)
   * - 0x040
     - ``RESULTS``
     - RO
     - 0
     - result packets sent
   * - 0x044
     - ``BAD_PACKETS``
     - RO
     - 0
     - bad packets dropped
   * - 0x048
     - ``DECODE_CYCLES``
     - RO
     - 0
     - cycles the engine spent on windows (sweeps and issue), not counting
       the wait of a started window for its detectors and the
       post-processor's cycles, which count in ``OSD_CYCLES``
   * - 0x04C
     - ``RECORDS``
     - RO
     - 0
     - records issued
   * - 0x050
     - ``EDGES``
     - RO
     - 0
     - valid bank entries issued
   * - 0x054
     - ``STALLS``
     - RO
     - 0
     - issue cycles lost to the hazard check, and one cycle at each group
       that reaches its check without the scoreboard's lookup a cycle ahead
       (the first group of every leg, and in a leg of exactly three
       records, a group of two that follows a one-record first group)
   * - 0x058
     - ``IDLE_PRIOR``
     - RO
     - 0
     - engine idle while a window waits for priors but not for its carry,
       from the first decode
   * - 0x05C
     - ``IDLE_INGEST``
     - RO
     - 0
     - engine idle while a window waits for its detectors but not for its
       carry, a started window whose detectors are not yet read included
   * - 0x060
     - ``IDLE_CARRY``
     - RO
     - 0
     - engine idle while a context's window waits for its carry, or for
       the detectors of the rounds that its carry changed
   * - 0x064
     - ``FIRST_PRIOR``
     - RO
     - 0
     - cycles from the first job to the end of its prior generation
   * - 0x068
     - ``WINDOWS``
     - RO
     - 0
     - windows decoded (not counting aborted and undecoded ones)
   * - 0x06C
     - ``ITERATIONS``
     - RO
     - 0
     - iterations run
   * - 0x070
     - ``LEGS``
     - RO
     - 0
     - legs run, over every decoded window
   * - 0x074
     - ``UNCONVERGED``
     - RO
     - 0
     - decoded windows committed with ``converged`` clear (a window that
       the post-processor solved is not counted)
   * - 0x078
     - ``DMA_BEATS``
     - RO
     - 0
     - read data beats taken on ``m_axi``
   * - 0x080
     - ``DESC0``
     - RW
     - 0
     - 1:0 kind (1 load, 2 swap), 12:8 table id, 16 bank, 31:24 context set of a swap
   * - 0x084
     - ``DESC1``
     - RW
     - 0
     - 15:0 first entry, 31:16 entries of a load
   * - 0x088
     - ``DESC2``
     - RW
     - 0
     - source byte address of a load
   * - 0x08C
     - ``DESC_PUSH``
     - WO
     -
     - any write pushes ``DESC0`` to ``DESC2`` as one descriptor
   * - 0x090
     - ``DESC_DONE``
     - RO
     - 0
     - oldest completion, removed by the read: 31 valid, 29:28 status (1 done, 2 error, 3 refused), 15:0 descriptor number
   * - 0x0A0
     - ``OSD_WINDOWS``
     - RO
     - 0
     - decoded windows that ran the post-processor
   * - 0x0A4
     - ``OSD_SOLVED``
     - RO
     - 0
     - of those, windows solved (header ``osd``)
   * - 0x0A8
     - ``OSD_OVERFLOW``
     - RO
     - 0
     - of those, windows past a limit (header ``osd_overflow``)
   * - 0x0AC
     - ``OSD_FAILED``
     - RO
     - 0
     - of those, windows without a solution (header ``osd_failed``)
   * - 0x0B0
     - ``OSD_CYCLES``
     - RO
     - 0
     - engine cycles spent in the post-processor

Counters wrap at 2^32 and are cleared by reset only.

.. list-table:: Context registers (base 0x100 + 0x40 * ctx)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CFG0``
     - RW
     - 0
     - 0 enable, 13:8 W, 21:16 C, 25:24 P
   * - 0x04
     - ``CFG1``
     - RW
     - 0
     - 9:0 M, 23:16 iteration limit
   * - 0x08
     - ``BUDGET``
     - RW
     - 0
     - deadline budget in cycles
   * - 0x0C
     - ``POSMAP0``
     - RW
     - 0
     - template of position i in bits 4i+3 : 4i, i = 0 to 7
   * - 0x10
     - ``POSMAP1``
     - RW
     - 0
     - template of position 8+i in bits 4i+3 : 4i, i = 0 to 7
   * - 0x14
     - ``POSMAP2``
     - RW
     - 0
     - template of position 16+i in bits 4i+3 : 4i, i = 0 to 1
   * - 0x18
     - ``CMD``
     - WO
     -
     - 0 abort
   * - 0x1C
     - ``STATUS``
     - RO
     - 0
     - 0 open, 1 config error (cleared by the next accepted enable), 4:2 last
       error code (kept until reset), 31:16 next expected round (0 while closed)
   * - 0x20
     - ``SEQ``
     - RO
     - 0
     - 15:0 next window sequence number, 19:16 experiment tag
   * - 0x24
     - ``TBLBANK``
     - RO
     - 0
     - 0 bank of the banked tables selected by the context

Writes to ``CFG0`` (other than the enable bit), ``CFG1``, ``BUDGET`` and the
position maps are ignored while the context is enabled. Setting the enable bit
is refused (the bit stays clear, ``STATUS.config_error`` and
``IRQ_STATUS.config_refused`` are set) unless 1 <= W <= 32, 1 <= C <= W,
1 <= M <= 512, ``W * ceil(M/64) <= 64``, P is 2 or 3 and the iteration limit is
at least 1. Clearing enable closes the context as an abort does. ``ALPHA_BETA``,
``RELAY`` and ``OSD`` are sampled at the start of each window's decode, and
``PWL_SHIFT`` at the start of its prior generation. ``CTRL.corr_out`` is
sampled when a window's commit starts, so a window in flight takes the old or
the new value. A window also takes its
context's P and iteration limit at the start of its decode and keeps them for
every leg, so a ``CFG0`` rewritten after enable is cleared applies only to
later windows.

Descriptor queue
~~~~~~~~~~~~~~~~

A write to ``DESC_PUSH`` copies ``DESC0`` to ``DESC2`` into the descriptor queue
and gives the descriptor the next number of a 16-bit count of accepted pushes,
0 after reset. The queue holds 16 descriptors besides the one running. A push
into a full queue is dropped, takes no number, and sets
``IRQ_STATUS.desc_full``. Descriptors run one at a time in push order.

Each descriptor ends with one completion (its number and a status) in a
completion queue of 16, and sets ``IRQ_STATUS.desc_done``. ``DESC_DONE`` reads
the oldest completion and removes it, and reads 0 when there is none. A
descriptor does not start while the completion queue is full, so no completion
is lost.

A load reads ``entries x words per entry`` 32-bit words from the source address
upward and writes them as table entries ``first`` onward, in order, word 0 of
each entry first. It is refused before any word is written when the kind or
table id is unknown, the entry count is zero, the address is not a multiple of
16, ``first + entries`` passes the table's size in the build, the table is
banked and its bank is in use, or the table is structural and the structural
update is not granted. A refused load sets ``IRQ_STATUS.table_refused``. A read
error ends the load with status error and ``IRQ_STATUS.dma_error``. The words of
the beats before the error stay written (see DMA), so a banked table's bank is
then marked failed (see Table banks), and a structural table must be loaded
again.

A swap completes with status done, or refused as Table banks says. Contexts
of the set that the build does not have are ignored. A refused swap and a
descriptor of an unknown kind both complete with status refused and set
``IRQ_STATUS.table_refused``, exactly as a refused load does.

DMA
~~~

The DMA reads with INCR bursts of 16-byte beats (``arsize`` 4) of up to 256
beats that never cross a 4 KB boundary, with at most two bursts outstanding.
``rready`` is high whenever a burst is outstanding, because every table takes a
beat's four words in one cycle and the DMA owns the table bus for the whole
load. A load therefore runs at the rate the subordinate returns beats, one beat
per cycle at most, and its descriptor completes within 8 cycles of the load's
last beat. Word k of a beat (bits 32k to 32k+31) is the word after word k-1 in
the load. Source addresses are taken modulo 2^32. The last beat of a load may be
partly used, and its unused words are read and dropped.

On an error response (SLVERR or DECERR) on a beat, every word of the load's
earlier beats is written and no word of that beat or of a later one. The DMA
takes every beat still due on its outstanding bursts with ``rready`` high and
issues no new burst. ``arvalid`` is never raised before the first load after
reset. A reset with bursts outstanding drops them: the subordinate is reset
with the block, and beats that arrive later are not expected.

Interrupt
~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both set.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - two rows of one group on one column
     - graph error on the window
   * - two rows of different groups on one column
     - the later row reads the earlier row's result
   * - a table write and a window that uses the table
     - refused whole while the bank is in use, or outside the structural grant (see Table banks and Structural updates)
   * - a ``TBL_DATA`` write and a descriptor load
     - the load wins; the write is dropped with ``table_refused``
   * - a swap and the formation of a window of a named context
     - a window formed in the swap's cycle keeps the old bank
   * - clearing ``struct_update`` and a structural load
     - the grant ends when the load ends, and a structural load waiting behind
       it is refused
   * - a carry and the arrival of its target round
     - the carry is applied either way, before the round is decoded
   * - an abort and a window in decode
     - the window finishes normally
   * - an abort and a window whose decode was offered before its detectors
       were all read
     - the window yields an aborted result
   * - an abort and a window queued for decode
     - the window yields an aborted result
   * - a bad packet and a window in decode on the same context
     - the window finishes; the truncated window follows it
   * - a register write and a window start
     - ``ALPHA_BETA``, ``RELAY`` and ``OSD`` apply from the next decode start
   * - an abort, a parity error or a structural update request and a window
       in the post-processor
     - the window finishes normally; a parity error flags it
   * - a write of 1 to an ``IRQ_STATUS`` bit and an event of that bit
     - the bit stays set
   * - a write to ``TBL_ERR`` and a parity error
     - the error is recorded after the clear
   * - parity errors of several units in one cycle
     - the count grows by their number; ``TBL_ERR`` keeps the first in the
       order engine, commit, prior generator
