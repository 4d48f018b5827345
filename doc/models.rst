Protocol models
===============

Two Murphi models check the rules that decide what a posterior read sees and
how windows pass between the units. ``make model`` builds them with rumur and
runs them outside CI. Each explores its whole state space in under five
minutes on two threads.

Posterior pipeline
------------------

``dv/murphi/pipeline.m`` models issue, the pending table, bank forwarding, the
iteration tag and convergence credit and cancel, one clock cycle per rule. It
has five column slots, five rows in four groups (one of them a group of two
records), a latency of four cycles from issue to bank write and three
iterations. The syndrome and two starting decisions are free, every write-back
may flip any of its columns, and issue may skip any cycle, which covers every
pattern of bubbles.

It checks that:

- no read sees a slot with a write still in flight (the write of the same
  cycle is forwarded);
- the memory term is applied exactly at the first read of a slot in each
  iteration after the first;
- a slot is pending exactly while a write to it is in flight;
- a leg that converged ends, once drained, with every row satisfied;
- no group waits longer than the pipeline latency.

Each check was shown to fail on a deliberately broken copy of the model:
crediting a row that flipped, dropping the cancel, leaving the second record
out of the group check, not writing the tag, and starting a record after
convergence without its kill.

It leaves out the data values (only hard decisions are kept), rows of two
records, the relay restart and graph errors.

Window lifecycle
----------------

``dv/murphi/window.m`` models two contexts, each with up to two experiments of
up to two windows, the per-context job queues, the two prior halves, four
solution buffers, the prior generation, decode and commit stages, the carry
channel, bad packets with truncation and the host abort. Contexts, halves and
buffers are symmetric, and the model uses that to cut its state space.

It checks that:

- every formed window is in exactly one place until its result leaves;
- each context's results leave in formation order, one per window;
- after the first aborted result of an experiment every later one is aborted;
- no window is decoded before the carry of the window before it;
- a prior half and a solution buffer belong to one window at a time;
- nothing deadlocks: the only state without a move is the one where every
  window has its result.

Removing the carry gate from window formation, or the experiment check from
carry arrival, makes the model fail, so both rules are needed.

It leaves out the detector buffers (they follow the prior halves), ring
capacity, the table banks and swaps, deadline ordering and the relay's
second solution buffer.

Decisions
---------

Writing the models settled these points, which the interface specification
and the architecture note state:

- The scoreboard checks both records of a group before the first issues.
- Convergence is decided only at the end of a group, and every record issued
  after that point is killed, including the second record of a group whose
  first record left before the decision.
- The iteration tag is written by every write that is not killed. The first
  read of a slot in an iteration is found by comparing the tag with the
  iteration parity, which is exact because reads of one slot are ordered by
  the scoreboard.
- A truncated last window waits for the carry of the window before it, like
  any other window of its experiment.
- A carry is applied only while its experiment is still the context's
  current one, and discarded otherwise.
- A window aborted before its decode starts passes every stage as a no-op, so
  that its result keeps its place in the context's order.

The counterexamples of the broken copies are covered by tests: the stale read
of a two-record group and back-to-back groups on one column in the
scoreboard's own testbench, the flip in the last counted row and the second
record after a completed count in the convergence unit test, and the stale
carry and truncation cases in the ingest unit test.
