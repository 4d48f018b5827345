Synthesis
=========

We synthesize the block at the slow corner of the ASAP7 platform (RVT cells,
SS libraries) against a 450 MHz clock (2,222 ps), lay it out unit by unit,
prove the netlists equal to the RTL and run a top-level test on the netlist
of the test build. The constraints are in ``syn/lbv.sdc`` and the layout
settings in ``syn/pnr/config.mk``. Which tool runs each step, its version and
its command lines are given in Tools (the README of the ``tools/`` folder),
which also tells where each run writes its netlist and reports.

Flow
----

- Full-size synthesis (``make synth``) builds ``lbv_top`` at the sizes of the
  specification, with the RAM macros that the layout would place.
- The test build (``make synth-test``) builds ``lbv_top`` at the test-build
  sizes. Its netlist is the one that the gate-level run simulates.
- Units alone (``make synth-<unit>``, or all of them with ``make
  synth-units``) build ``lbv_cnp``, ``lbv_benes``, ``lbv_hazard_sb``,
  ``lbv_post_mem``, ``lbv_vnu``, ``lbv_graph_store``, ``lbv_dma``,
  ``lbv_sched`` and ``lbv_ingest`` at their default parameters.
- Layout (``make pnr-<unit>``, or ``make pnr`` for every unit) synthesizes a
  unit alone and takes that netlist through the stock OpenROAD-flow-scripts
  flow to a routed layout.
- Equivalence (``make eqcheck``) proves each routed netlist (the flow's
  ``6_final.v``) and each netlist of ``make synth-<unit>`` equal to the RTL of
  its unit at the same sizes.
- Gate-level simulation (``make gatesim``) runs three top-level tests on the
  whole netlist of ``make synth-test``, and ``make gatesim-units`` runs the
  RTL test build with some units taken from their netlists.

Registers keep the polarity of their RTL signals in every netlist, so that the
equivalence proof can match them register by register.

A synthesis run reports two setup figures. The netlist timing uses an ideal
clock and leaves wide nets unbuffered, except that synthesis builds buffer
trees on every net that reaches 16 or more register or macro data pins. The
layout estimate adds wires, the clock tree and buffers. A run fails when
either shows negative setup slack. Hold is not timed before layout.

The block is far past 40,000 cells, so it is laid out unit by unit: every unit
that ``lbv_top`` instantiates and every unit of the engine. A unit is laid out
at its default size where it has under about 150,000 cells, and otherwise at
reduced sizes that keep every structure of the full size and scale only the
number of words, contexts, records or table entries:

- The posterior memory is laid out at 24 words per bank, the test build's
  size, and the VNU at 8 words, because about 130,000 of its cells do not
  scale with the words.
- The graph store stays far over the limit at reduced sizes and is laid out
  as its record pool, its loader and its issue, which holds the sequencer and
  the scoreboard at 24 words. Only its phase select is left outside these.
- The prior generator is laid out as its schedule path
  (``lbv_prior_gen_sched``, at 8,192 schedule entries) and its lane
  (``lbv_prior_gen_lane``, laid out once for its 16 instances). The schedule
  path stays far over the limit, because its slot scratch of 256 slots is read
  by 64 mechanisms at once and does not scale with the tables. The mechanism
  table, its decode, the prior buffer and the prior generator's control are
  in no layout.
- The engine is laid out through its units: its control
  (``bp_engine_ctl``), its delay line with the write and convergence
  registers (``bp_engine_pipe``), its parity reports and events
  (``bp_engine_report``) and the engine units above. The engine itself holds
  only their instances.

The parameters and cell counts of each reduced unit are in Tools, section
Layout. Timing is signed off at the WC corner (slow libraries) and the BC
corner (fast libraries). A unit passes with every signal net routed, an empty
router DRC report, no negative setup or hold slack at either corner, and a
minimum and a maximum delay on every port but the clock.

The equivalence proof takes the unknown values of the reference (an index
past the end of an array, for example) as free to choose, and the results
below say where it did so. A time-out or an undecided proof is a failure.

The gate-level testbench is built with ``TB_NETLIST``. It gives the netlist
no size parameters and leaves out the two hooks that reach inside the RTL:
the relay leg gap, which watches the engine's issue, and the parity flips,
which force the table bus. In that build a parity test stops at its first
flip and a relay test with ``+perf`` fails, so neither is run on a netlist.
Every register of the netlist starts unknown, and ``tb_xcheck`` asserts that
every handshake output and ``irq`` is known from the end of reset on, and that
the fields of each AXI channel are known while its valid is high. The run has
no delays, so it checks the logic that synthesis built and not its timing.
``make gatesim-units`` takes from their netlists the eight units that drive
the block's control outputs (the reset synchronizer, the registers, the DMA,
the ingest, the scheduler, the commit, the convergence check and the relay),
at the test-build sizes, and runs the rest of the block as RTL.

Memories
--------

Every run defines ``LBV_ASAP7_MACROS`` and reads the tiling modules of
``rtl/lbv_asap7.f``, so the netlist holds the RAM macros that the layout
places. An array of up to 4,096 bits is built from flip-flops (a posterior
bank holds 1,760 bits and a memory-value bank 1,600). A larger array is tiled
from the platform's RAMs and register files by its access, as the
microarchitecture note describes (Libreville-BPD microarchitecture, section
Macro mapping), and a run stops if such an array is still built from flops.

The macros' timing and area come from their Liberty models in the ASAP7
platform of OpenROAD-flow-scripts. These models give every size the same
clock-to-output delay (218 ps) and setup (50 ps), at a typical corner (0.7 V,
25 C) only, while the cells are timed at the slow corner. Paths at macro pins
are therefore only as good as those models. Our behavioural macro models are
for simulation only and are never read by synthesis.

The macros of the full-size block:

.. csv-table::
   :header-rows: 1
   :widths: 50 30 10

   Memory, Macro, Count
   "prior generator schedule, 32 fill banks x 2 table banks", "2,048 x 39 RAM", 64
   check state, 128 x 64 register file, 64
   graph records, 256 x 256 RAM, 33
   prior generator mechanisms, "2,048 x 39 RAM", 32
   bank address delay, 32 x 46 register file, 26
   solution buffers, 128 x 64 register file, 20
   Benes delay, 32 x 46 register file, 19
   "ingest ring, job information and carries", 128 x 64 register file, 18
   commit columns, "2,048 x 39 RAM", 16
   prior halves, 256 x 256 RAM, 8
   commit observables and boundaries, "2,048 x 39 RAM", 8
   scheduler jobs, 32 x 46 register file, 8

The counts follow from the tiling of the wrappers, which gives 316 macros (120
RAMs of 2,048 x 39, 41 RAMs of 256 x 256, 102 register files of 128 x 64 and
53 of 32 x 46). ``make synth`` at commit 0e477c0 measured 316 macros of
547,727 square micrometres.

Where an index of n bits names an array of fewer than 2^n entries, the RTL
selects among the entries that exist, and the record FIFO of the issue reads a
copy padded to the pointer range with empty entries. The checkers assert that
the FIFO pointers, the carry slot and the solution buffer index stay in range.
The elaboration check (``make elab``, on the default build at commit c247680)
gave no warning of a read past the end of an array in those files. The
warnings left were in the RAM wrappers (a posterior bank of 160 words and the
graph pool of 768 records behind wider addresses) and in a position-map read
of the package.

Constraints
-----------

The same constraints serve ``lbv_top``, a unit synthesized alone and a unit
laid out alone.

- One clock ``clk`` of 2,222 ps, with 60 ps of setup and 20 ps of hold
  uncertainty until the clock tree exists.
- Every data port has a maximum delay of a third of the period (733 ps)
  outside the block. Inputs are driven by a ``BUFx2_ASAP7_75t_R`` cell and
  outputs drive 2 fF.
- Inputs have a minimum delay of 40 ps and outputs one of 10 ps. The input
  minimums of ``lbv_top`` count from the clock edge at its ports.
- ``rst_n`` gets the same maximum delay but is a false path, and so are the
  asynchronous clear pins, because the reset net is not buffered before
  placement. Paths from the synchronized reset into data logic (the port
  handshakes) are timed. In layout the reset is timed from clock tree
  synthesis on, once placement has buffered its net.

A unit alone takes its input minimums against a virtual clock
``clk_neighbour`` of the same period, because inside the block each of its
inputs comes from a register under the same clock tree. From the floorplan on
the router gives that clock the arrival of the clock at the unit's own
registers (a hook of the flow does this, see Tools, section Layout). Against the ideal edge,
the hold repair would pad every path from an input by the depth of the unit's
tree. The virtual clock has one latency for both corners, and hold takes the
earliest arrival at either corner, so at WC a neighbour's register may be
taken to see the clock earlier than any register of the unit does. Outputs
keep their minimum of 10 ps against the clock edge, because the latest
arrival at WC would fail every output at BC. The hold of a path between two
units is therefore checked at the input of the unit that reads it.

Some inputs of a unit alone come straight from a register of another unit.
They get a maximum delay of 150 ps, the clock-to-output of a flip-flop at the
slow corner into about 12 fF, instead of a third of the period:

.. csv-table::
   :header-rows: 1
   :widths: 40 60

   Input, Driven inside the block by
   "``regs_all_tbl``, ``regs_all_tbl_valid``", the register block's bus register
   ``eng_gs_issue_hold``, the engine control
   ``regs_gs_tmpl``, the register block's directory registers
   ``rd_half``, the prior generator's stage 1 register

No port of ``lbv_top`` is among them, and the block keeps a third of the
period at all its ports. Every other port of a unit keeps the default budget,
which is pessimistic where another unit drives it from a register. The job
port of the graph store (``sch_eng_load_job``) keeps it, because the scheduler
drives it from its job RAM through the wrapper's hold select.

The schedule path of the prior generator alone has one further exception.
Its slot numbers (``rd_slot``) get a maximum input delay of 250 ps, because
they come straight from the mechanism RAM's read data (the macro's 218 ps
clock-to-output and some wire). The slot values that it selects with them
are registered inside the unit, so its outputs keep the default budget.

Layout settings
~~~~~~~~~~~~~~~

Every unit runs from ``syn/pnr/config.mk`` with the constraints above, the
platform's six RAM and register-file macros, a placement density of 0.60 and
a square core. The hold repair aims at 10 ps (``HOLD_SLACK_MARGIN``), so that
the routed netlist keeps some margin at BC, and the setup repair at 0 ps.

.. csv-table::
   :header-rows: 1
   :widths: 30 20 50

   Unit, Core utilization, Reason
   every other unit, 45%, the default of the configuration
   ``reset_sync``, "fixed die of 30 x 30 um", the power grid needs a core of some 20 um across
   ``sol_store``, 18%, "macros in pairs with a channel between them, placed by our script"
   "``ingest``, ``commit``, ``cnp``, ``bp_engine_pipe``", 30%, "macros in pairs with a channel between them, placed by our script"
   ``graph_store_load``, 30%, its ports need a longer die edge
   ``bp_engine_ctl``, 25%, "it has more ports than the die edge holds at 45%"

The ports of ``vnu``, ``graph_store_load`` and ``graph_store_issue`` do not
fit on every second track of M4 and M5, so they take every track of M4 to M7.

Every RAM and register file of the platform has its signal pins on its left
edge, on M4, and its own M4 supply straps start 24 nm inside that edge. Where
the router drops a via onto such a pin or just inside it, the via's M4 end
comes too close to the strap or to the macro's M4 obstruction. The macros of
``sol_store``, ``ingest``, ``commit``, ``cnp`` and ``bp_engine_pipe`` are
therefore placed by our own script (``syn/pnr/macro_place.tcl``), which the macro placer then finds fixed:

- Macros stand in pairs of columns whose pin edges face a 20 um channel, with
  the back edges of neighbouring pairs 1 um apart, and the arrangement is
  centred in the core at least 10 um from its edge.
- Each macro is moved by less than a track, so that its pins lie on the M4
  tracks and half-way between two M5 tracks.
- M5 is blocked over the outer 0.1 um of every pin edge, so no via can land
  on a pin and each pin is reached on M4 from outside.
- Rows and the power grid keep 4 um off the sides of the macros
  (``MACRO_ROWS_HALO_X``).

Elsewhere the macro placer places the macros with a 10 um halo. With 2 um
halos, two register files stood pin edge against pin edge and the router left
spacing faults between them.

Results
-------

Each table holds the latest run of each target, with the commit it measured.
Slacks are in ps at the slow corner, area in square micrometres and times in
seconds. A figure that the run did not record is given as such. The machine
was shared with other jobs in many of these runs, so run times are only a
guide.

Synthesis
~~~~~~~~~

.. csv-table::
   :header-rows: 1

   Target, Commit, Cells, Registers, Macros, Area, Macro area, Netlist slack, Layout estimate, Failing endpoints, Peak memory
   ``make synth``, c830c22, "2,797,079", "625,655", 316, "949,003", "547,727", +10.7, +21, 0, 8.9 GB
   ``make synth-test``, c830c22, "1,484,488", "296,659", 165, "534,620", "321,347", -293.5, +8, 7, 4.9 GB

Both runs are of the release RTL (commit c830c22 differs from commit 490d734
only in documents and layout settings). ``make synth`` ran in 3 minutes 49
seconds, alone on the machine, and meets the clock. Its worst path runs from
the head of the ingest's event queue to the ring's used count
(``u_ingest.u_parse.evt_head_q`` to ``u_ingest.u_ring.used_q``, 22 cells,
+10.7 ps). ``make synth-test`` fails the netlist timing on the same path, by
-293.5 ps at 7 endpoints (29 cells), while its layout estimate keeps 8 ps. The
ingest did not change since the run of commit 0e477c0, whose test build met the
clock with +43.8 ps, so the miss comes from another draw of the cells on that
path (see Known issues, Missed targets).

The units alone, at their default sizes. Area counts the macros, which only
the check-node processor (its check state) and the graph store (its record
pool) hold when synthesized alone.

.. csv-table::
   :header-rows: 1

   Target, Commit, Cells, Registers, Area, Netlist slack, Layout estimate, Failing endpoints, Peak memory
   ``make synth-cnp``, b7fa8bf, "11,300", "2,653", "3,775", +57, +88, 0, not recorded
   ``make synth-benes``, b7fa8bf, "32,431", "5,378", "4,489", +628, +307, 0, not recorded
   ``make synth-hazard_sb``, b7fa8bf, "124,605", "20,482", "18,602", +258, +262, 0, not recorded
   ``make synth-post_mem``, ae2b7ff, "850,082", "229,504", "123,724", +310.3, +594, 0, not recorded
   ``make synth-vnu``, c68f9f5, "920,326", not recorded, not recorded, +117.6, +21, 0, 2.8 GB
   ``make synth-graph_store``, ee019fa, "346,093", "61,698", "140,907", +50.7, +6, 0, 1.6 GB
   ``make synth-dma``, b7fa8bf, "15,993", "4,488", "2,383", +110, +21, 0, not recorded
   ``make synth-sched``, 0e477c0, "15,517", not recorded, not recorded, +150.9, +154, 0, 0.1 GB
   ``make synth-ingest``, 0e477c0, "42,037", not recorded, not recorded, +38.0, +2, 0, 0.3 GB

The latest path of the layout estimate of ``make synth-ingest`` at commit
0e477c0 is in the window unit, with 2 ps to spare.

Layout
~~~~~~

Cells are those of the unit's netlist before layout. Util. is the
utilization that the run reported.

.. csv-table::
   :header-rows: 1

   Target, Commit, Cells, Area, Util., WC setup, WC hold, BC setup, BC hold, DRC, Run time, Peak memory
   ``make pnr-reset_sync``, ee019fa, 5, 8, 1%, "+1,270.5", +23.6, "+1,356.2", +11.5, 0, 43, 0.4 GB
   ``make pnr-regs``, a120762, "21,431", "3,794", 52%, +271.8, +30.0, +507.1, +14.6, 0, 124, 0.6 GB
   ``make pnr-dma``, ee019fa, "2,633", 444, 55%, +559.3, +20.9, +630.7, +19.0, 0, 39, 0.4 GB
   ``make pnr-ingest``, 0e477c0, not recorded, "12,008", 32%, +330.9, +31.5, +511.8, +4.1, 0, 93, not recorded
   ``make pnr-sched``, 38ef5ce, not recorded, "3,400", 51%, +347.9, +25.4, +533.0, +13.1, 0, 57, not recorded
   ``make pnr-prior_gen_sched``, c830c22, "334,469", "238,550", 48%, -69.1, +26.3, +632.7, +12.4, 0, "1,312", 18.2 GB
   ``make pnr-prior_gen_lane``, b6f8f2f, 470, 70, 54%, +266.4, +15.5, +863.0, +11.5, 0, 39, not recorded
   ``make pnr-graph_store_pool``, b6f8f2f, "27,482", "36,448", 47%, +121.8, +72.7, +405.1, +14.4, 0, 198, not recorded
   ``make pnr-graph_store_load``, 38ef5ce, not recorded, "6,710", 37%, +546.2, +20.7, +625.9, +21.4, 0, 87, not recorded
   ``make pnr-graph_store_issue``, 38ef5ce, not recorded, "30,102", 53%, +339.1, +31.0, +543.3, +14.7, 0, 259, not recorded
   ``make pnr-hazard_sb``, ee019fa, "124,605", "20,962", 51%, +573.4, +26.1, +635.0, +19.4, 0, 208, 2.5 GB
   ``make pnr-post_mem``, 2f9eb81, "146,163", "28,017", 60%, +103.7, +60.9, +840.9, +16.9, 0, 235, not recorded
   ``make pnr-benes``, ee019fa, "32,431", "5,059", 51%, "+1,080.8", +19.0, "+1,241.7", +17.5, 0, 76, 0.9 GB
   ``make pnr-cnp``, d747195, "11,300", "4,098", 32%, +669.8, +33.0, "+1,068.9", +13.6, 0, 49, 0.6 GB
   ``make pnr-vnu``, ed04f8e, "140,715", "24,561", 53%, +209.9, +28.3, +467.7, +10.9, 0, 213, not recorded
   ``make pnr-conv``, 38ef5ce, not recorded, 64, 63%, +87.4, +26.8, +652.7, +28.3, 0, 38, not recorded
   ``make pnr-relay``, ee019fa, 196, 40, 60%, +278.6, +26.7, +497.8, +16.1, 0, 30, 0.4 GB
   ``make pnr-bp_engine_ctl``, 38ef5ce, not recorded, 674, 32%, +429.1, +16.4, +566.4, +21.1, 0, 44, not recorded
   ``make pnr-commit``, ed04f8e, "15,073", "85,035", 31%, +371.6, +43.6, +543.2, +12.7, 0, 88, not recorded
   ``make pnr-sol_store``, 840513b, not recorded, "6,579", 20%, +333.8, +34.3, +902.8, +31.6, 0, 76, not recorded

Every unit but the prior generator's schedule path passes, with every net
routed and no router fault. The schedule path routes every net with no fault
and meets hold at both corners and setup at BC, but misses setup at WC by
-69.1 ps on paths from ``rd_slot`` through the scratch select into the slot
value registers, about 260 ps of them hold buffers (see Known issues).

Layouts of a unit alone take the default port budgets around logic that sits
between two registers inside the block, so a slack at a port is a bound and
not the block's figure.

Equivalence
~~~~~~~~~~~

.. csv-table::
   :header-rows: 1

   Target, Commit, Netlist, Proof time, Result
   ``make eqcheck-pnr-reset_sync``, ee019fa, routed, 0, proved
   ``make eqcheck-pnr-regs``, a120762, routed, 16, "proved, unknowns free"
   ``make eqcheck-pnr-dma``, ee019fa, routed, 1, proved
   ``make eqcheck-pnr-ingest``, 0e477c0, routed, 18, proved
   ``make eqcheck-pnr-sched``, 38ef5ce, routed, 10, "proved, unknowns not recorded"
   ``make eqcheck-pnr-prior_gen_sched``, cda908e, routed, 332, "proved, unknowns free"
   ``make eqcheck-pnr-prior_gen_lane``, b6f8f2f, routed, 1, proved
   ``make eqcheck-pnr-graph_store_pool``, b6f8f2f, routed, 10, proved
   ``make eqcheck-pnr-graph_store_load``, 38ef5ce, routed, 11, "proved, unknowns not recorded"
   ``make eqcheck-pnr-graph_store_issue``, 38ef5ce, routed, 151, "proved, unknowns not recorded"
   ``make eqcheck-pnr-hazard_sb``, ee019fa, routed, 73, "proved, unknowns free"
   ``make eqcheck-pnr-post_mem``, 2f9eb81, routed, 37, "proved, unknowns free"
   ``make eqcheck-pnr-benes``, ee019fa, routed, 4, proved
   ``make eqcheck-pnr-cnp``, d747195, routed, 3, proved
   ``make eqcheck-pnr-vnu``, ed04f8e, routed, 66, proved
   ``make eqcheck-pnr-conv``, 38ef5ce, routed, 1, "proved, unknowns not recorded"
   ``make eqcheck-pnr-relay``, ee019fa, routed, 0, proved
   ``make eqcheck-pnr-bp_engine_ctl``, 38ef5ce, routed, 3, "proved, unknowns not recorded"
   ``make eqcheck-pnr-commit``, ed04f8e, routed, 8, "proved, unknowns free"
   ``make eqcheck-pnr-sol_store``, 840513b, routed, not recorded, proved
   ``make eqcheck-synth-cnp``, eea3eb1, synthesized, 37, proved
   ``make eqcheck-synth-benes``, eea3eb1, synthesized, 43, proved
   ``make eqcheck-synth-hazard_sb``, eea3eb1, synthesized, 344, "proved, unknowns free"
   ``make eqcheck-synth-dma``, eea3eb1, synthesized, 11, proved
   ``make eqcheck-synth-post_mem``, 2f9eb81, synthesized, 249, "proved, unknowns free"
   ``make eqcheck-synth-vnu``, c68f9f5, synthesized, 856, proved
   ``make eqcheck-synth-ingest``, 0e477c0, synthesized, 18, proved
   ``make eqcheck-synth-sched``, 0e477c0, synthesized, 4, proved
   ``make eqcheck-synth-graph_store``, ee019fa, synthesized, "2,087 (budget 2,100), 8 threads, 8.2 GB", "not proved, undecided"

Every routed netlist in the layout table is proved equal to its RTL, the
schedule path's included, whose layout misses the clock. The proofs of
commit 38ef5ce were recorded without saying whether the reference held
unknown values. The proof of the full-size graph store was stopped undecided
twice, to leave the machine to other runs, and counts as a failure.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header-rows: 1

   Target, Commit, Test, Netlist, Run time, Result
   ``make gatesim``, 0e477c0, ``top_registers``, "whole netlist of ``make synth-test``, 1,485,962 cells", 235 with its build, pass
   ``make gatesim-units GATE_TEST=top_smoke``, not recorded, ``top_smoke``, "eight unit netlists in the RTL test build", 179, pass
   ``make gatesim-units GATE_TEST=top_reset``, not recorded, ``top_reset``, "eight unit netlists in the RTL test build", 469, pass

``top_registers`` walks the registers four times, resets the block again,
writes the 4,536 table words of ``hp_small`` and decodes its 8 windows. In
the run of commit 0e477c0 the windows matched the reference model (5
converged), the control outputs read ``1011010000`` (from
``s_axis_syn_tready`` to ``irq``) in the first cycle out of reset, and no
assertion of ``tb_xcheck`` failed. The netlist of that run meets the clock.
``top_reset`` resets the block again in the middle of its traffic. Both runs
of ``make gatesim-units`` found every handshake output and ``irq`` known from
the first cycle out of reset and every AXI channel field known while its
valid was high.

Open items
----------

The layout of the prior generator's schedule path misses WC setup, the
full-size graph store's netlist is not proved, the test build and some units
meet the clock with only a few picoseconds in the layout estimate, the macro
paths rest on typical-corner models, and the gate-level run has no delays.
Known issues lists these with their reasons, under Missed targets and
Weaknesses, together with the commits at which each unit was last laid out.
