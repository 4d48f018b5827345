Known issues
============

Each line is a failing test, a missed target, a weakness found by review or a
feature not yet built, with its reason.

Features not yet built
----------------------

- Relay controller (legs 1 to 4, weights, solution selection): not built yet; every window runs leg 0.
- Schedule-driven priors (schedule table and directory, PWL and heating tables, shadow banks): not built yet; idle and transport mechanisms are skipped.
- Deadline ordering, structural-update state: not built yet; the scheduler takes the oldest job.
- DMA and descriptor queue: not built yet; ``m_axi`` is tied off and tables are written through the indirect window only.
- Correction-vector output: not built yet.
- Mapping of the RAM wrappers to the ASAP7 macros: not built yet; every wrapper is the behavioural array.
- Coverage, formal, mutant, synthesis and layout targets: not run yet.
- Table banks, swaps and the structural-update grant (interface specification, Table banks): specified, not built yet; a table write during traffic is accepted unchecked.
- ``IDLE_CARRY`` counts nothing: the ingest does not yet tell the scheduler that a context's next window waits for its carry.
