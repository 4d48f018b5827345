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
  ``lbv_sched``, ``lbv_ingest``, ``lbv_osd`` and ``lbv_osd_rows`` at their
  default parameters.
- Layout (``make pnr-<unit>``, or ``make pnr`` for every unit) synthesizes a
  unit alone and takes that netlist through the stock OpenROAD-flow-scripts
  flow to a routed layout.
- Equivalence (``make eqcheck``) proves each routed netlist (the flow's
  ``6_final.v``) and each netlist of ``make synth-<unit>`` equal to the RTL of
  its unit at the same sizes.
- Gate-level simulation (``make gatesim``) runs four top-level tests on the
  whole netlist of ``make synth-test``, and ``make gatesim-units`` runs the
  RTL test build with some units taken from their netlists.

Registers keep the polarity of their RTL signals in every netlist, so that the
equivalence proof can match them register by register.

Every path that missed the clock, or met it by a few picoseconds, in an
earlier run of the whole block is
listed in ``syn/watched_paths.txt``. ``make synth`` and ``make synth-test``
time each of them by name and print its slack. Each must keep at least
100 ps, because runs move paths by tens to hundreds of picoseconds without a
change of their logic, and a run fails when one keeps less, when its report
gives no slack or when a pattern names no register.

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
  the scoreboard at 24 words. The graph store itself holds only their
  instances.
- The prior generator is laid out as its schedule path
  (``lbv_prior_gen_sched``, at 8,192 schedule entries) and its lane
  (``lbv_prior_gen_lane``, laid out once for its 16 instances), its
  mechanism path (``lbv_prior_gen_mech``: the job, the round lookahead and
  walk, the mechanism lists and their decode) and its prior buffer
  (``lbv_prior_gen_buffer``), the last two at their default sizes because
  their large arrays are RAM macros. The schedule path stays far over the
  limit, because its slot scratch of 256 slots is read by 64 mechanisms at
  once and does not scale with the tables. The prior generator itself holds
  only their instances.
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
   solution buffers, 128 x 64 register file, 20
   "ingest ring, job information and carries", 128 x 64 register file, 18
   commit columns, "2,048 x 39 RAM", 16
   prior halves, 256 x 256 RAM, 8
   commit observables and boundaries, "2,048 x 39 RAM", 8
   scheduler jobs, 32 x 46 register file, 8

The counts follow from the tiling of the wrappers, which gives 271 macros (120
RAMs of 2,048 x 39, 41 RAMs of 256 x 256, 102 register files of 128 x 64 and
8 of 32 x 46). The engine's delay line keeps its Benes control and bank
addresses in flip-flop stages of at most 4,096 bits each. ``make synth`` at
commit 0b9d1bf measured 271 macros of 544,018.5 square micrometres.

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
  outputs drive 2 fF, except the outputs of port pairs (see Port pairs).
- Inputs have a minimum delay of 40 ps and outputs one of 10 ps.
- ``rst_n`` gets the same maximum delay but is a false path, and so are the
  asynchronous clear pins, because the reset net is not buffered before
  placement. Paths from the synchronized reset into data logic (the port
  handshakes) are timed. In layout the reset is timed from clock tree
  synthesis on, once placement has buffered its net.

The ports of ``lbv_top`` count from the clock edge at its ports. The units
below take some of them straight from there, and keep them on that edge
when they are synthesized or laid out alone (see Units alone).

.. csv-table::
   :header-rows: 1

   Unit, Ports of the block
   ``reset_sync``, ``rst_n``
   ``regs``, "``s_axil_*``, ``irq``"
   ``dma``, ``m_axi_*``
   ``ingest``, "``s_axis_syn_*``"
   ``commit``, "``m_axis_res_*``"

Units alone
~~~~~~~~~~~

Inside the block every other port of a unit is launched or captured by a
register under the same clock tree. A unit alone therefore takes the input
delays of those ports against a virtual clock ``clk_neighbour`` of the same
period, which the router aligns to the arrival of the clock at the unit's
own registers from the floorplan on (a hook of the flow does this, see
Tools, section Layout). Before the tree exists the virtual clock has no
latency, so synthesis sees the ideal edge. Against the ideal edge an input
maximum would gain the whole insertion delay of the tree, several hundred
picoseconds at WC in the larger units, so it would be no bound.

The virtual clock has one latency for both corners. Its early value is the
earliest arrival at BC and its late value the latest arrival at WC. This has
the following effects:

- Input maximums are launched at the latest WC arrival. At WC this is
  pessimistic by the skew of the unit's tree, and at BC also by the
  difference between the corners. They are never optimistic.
- Input minimums are launched at the earliest BC arrival, which is
  pessimistic at WC.
- Output maximums against the virtual clock would be captured at the
  earliest BC arrival, pessimistic at WC by the difference between the
  corners. A path from an input to an output would lose the whole spread
  between the two values.

In layout the output maximums of a unit are therefore captured at the clock
pin of one of its registers (``-reference_pin``), which gives the tree's
arrival at each corner. That arrival lies within the tree's skew of the
capturing register's, and never after the late value of the reader's virtual
clock. Synthesis keeps the outputs on the virtual clock, because its layout
estimate counts the tree for a virtual clock and not at a pin. The layout
settings set ``LBV_LAYOUT``, which selects the pin.

Output minimums stay on the clock edge in every run, because a hold check
against the virtual clock would capture at the latest WC arrival and fail
every output at BC. The hold of a path between two units is therefore
checked at the input of the unit that reads it.

The block's own ports keep their minimum and maximum delays on the clock
edge in a unit too, because their budgets count from it. The unit's tree
then counts against the hold of the block's inputs and for their setup, as
it does in the block. The hold repair must give such an input a path at
least as long as the tree's insertion delay at each corner, less the 40 ps
minimum, and that delay lengthens the input's setup path as well. The
block's clock distribution above the units is not laid out, and it would add
to the hold that these inputs need.

Port pairs
~~~~~~~~~~

Where a unit drives another from a register or a macro, the two ports are
given as a pair, and the cycle between the two registers is split three
ways:

- the driver's share, from the driver's clock to its port, with the setup
  uncertainty, which both layouts take;
- a share for the wire between the two units and the skew between their
  clock trees, which neither layout contains;
- the reader's share, the rest of the period.

The reader's maximum input delay is the driver's share and the wire's, and
the driver's maximum output delay is the period less its own share, so the
three shares add up to one period. The driver's port drives the wire's
capacitance and the readers' pins in place of the usual 2 fF.

.. csv-table::
   :header-rows: 1
   :widths: 22 22 8 10 8 8 22

   Input, Output, Driver (ps), Wire and skew (ps), Reader (ps), Load (fF), Driven by
   "``regs_all_tbl``, ``regs_all_tbl_valid``", same names, 320, 630, "1,272", 35, the register block's bus register
   "``regs_gs_tmpl``, ``regs_cmt_tmpl``, ``regs_pg_tmpl``", ``regs_all_tmpl``, 320, 630, "1,272", 35, the register block's directory registers
   ``eng_gs_issue_hold``, same name, 280, 223, "1,719", 66, the engine control's hold register
   "``rows_osd_valid``, ``rows_osd_row``", same names, 320, 153, "1,749", 50, the row former's output register
   "``rd_en``, ``rd_half``, ``rd_slot``", "``mech_sched_rd_en``, ``mech_sched_rd_half``, ``mech_sched_rd_slot``", 900, 440, 882, 35, "the mechanism path's stage 1 valid and half registers, and its RAM's macros through the wrapper's read select"

The block is not assembled, so the wires are estimates:

- The full-size netlist has 997,069 square micrometres of cells and macros
  (``make synth``, commit 73dbc61), some 1.6 mm across at 40% utilization,
  which is about that of the unit layouts.
- A wire between two units is taken as long as the side of the larger of
  their dies at the size laid out, rounded up to 0.1 mm: 0.3 mm from the
  row former to the solver, 0.7 mm from the mechanism path to the schedule
  path, and 0.4 mm from the engine control to the issue, which is 241 um
  across at 24 words and larger at 160. The table bus reaches five units
  (the commit, the VNU, the record pool and the mechanism and schedule
  paths) and the template directory three (the commit, the loader and the
  mechanism path). These are among the largest units, so the farthest
  reader is taken 1.2 mm away.
- Wires run on M6 and M7, at the platform's 12.2 ohm and 0.162 fF per
  micrometre, and each reader's port is taken as 1 fF, the input buffer
  that the router places there.
- Up to 0.5 mm a wire is left unrepeated. The driver's port drives its whole
  capacitance and the readers' pins, and the share is the wire's Elmore
  delay to the far pin: 93 ps at 0.3 mm and 163 ps at 0.4 mm.
- A longer wire is faster with a ``BUFx12f_ASAP7_75t_R`` every 0.2 mm. A
  chain of such segments, timed with the slow library and the wire figures
  above, takes 95 ps a segment. The share is one segment for each 0.2 mm
  begun, 380 ps at 0.7 mm and 570 ps at 1.2 mm, against 493 ps and 1.4 ns
  unrepeated. The driver's port then drives the first segment and its
  repeater (35 fF). These repeaters belong to the assembly of the block.
- The trees of two units are balanced only where the block is assembled,
  and every pair allows 60 ps of skew between them, as much as the setup
  uncertainty.

With the loads of their pairs, the drivers' registers reached their ports
175 to 193 ps after their clocks at WC (``make pnr-regs``, ``make
pnr-bp_engine_ctl`` and ``make pnr-osd_rows``, commit a5c809a), and the
register whose clock pin captures the outputs saw the clock up to 14 ps
earlier, so a register's share is 280 ps. The register block and the row
former get 320 ps, so that their own layouts keep some 50 ps at WC, because
their readers take the bus and the rows into little logic. The issue hold
keeps 280 ps, because its reader's scoreboard check is among the longest
paths of the block.

The mechanism path's read enable fans out from its stage 1 valid, and its
slot numbers leave the RAM's macros through the wrapper's read select, after
the macro's 218 ps clock-to-output. Into the pair's load they reached their
ports 554 ps and 584 ps after their clocks at WC (``make
pnr-prior_gen_mech``, commit 6489fc1). The schedule path takes all three
straight into flops, so the pair leaves most of the cycle to the driver.

The pairs take the usual input minimum of 40 ps on the reader's virtual
clock, which leaves nothing for the skew between the two trees. The slot
numbers' driver reached the port no earlier than 132 ps after the wrapper's
hold register saw the clock at BC in the same layout.

Every other port of a unit keeps the default budgets, which are pessimistic
where another unit drives it from a register over a short wire. They do not
bound a path with logic on both sides of the port, which gets two budgets
around its one cycle. The job port of the graph store
(``sch_eng_load_job``) is such a port, because the scheduler drives it from
its job RAM through the wrapper's hold select.

Layout settings
~~~~~~~~~~~~~~~

Every unit runs from ``syn/pnr/config.mk`` with the constraints above, the
platform's six RAM and register-file macros, a placement density of 0.60 and
a square core. The hold repair aims at 10 ps (``HOLD_SLACK_MARGIN``), so that
the routed netlist keeps some margin at BC, and at 40 ps in the schedule path
(see Layout). The setup repair aims at 0 ps.
They also set ``LBV_LAYOUT``, so that the constraints capture a unit's
outputs at a register's clock pin.

.. csv-table::
   :header-rows: 1
   :widths: 30 20 50

   Unit, Core utilization, Reason
   every other unit, 45%, the default of the configuration
   ``reset_sync``, "fixed die of 30 x 30 um", the power grid needs a core of some 20 um across
   ``sol_store``, 18%, "macros in pairs with a channel between them, placed by our script"
   "``ingest``, ``commit``, ``cnp``, ``prior_gen_mech``, ``prior_gen_buffer``", 30%, "macros in pairs with a channel between them, placed by our script"
   ``graph_store_load``, 30%, its ports need a longer die edge
   ``bp_engine_ctl``, 25%, "it has more ports than the die edge holds at 45%"

The ports of ``vnu``, ``graph_store_load``, ``graph_store_issue`` and
``bp_engine_pipe`` do not fit on every second track of M4 and M5, so they
take every track of M4 to M7.

Every RAM and register file of the platform has its signal pins on its left
edge, on M4, and its own M4 supply straps start 24 nm inside that edge. Where
the router drops a via onto such a pin or just inside it, the via's M4 end
comes too close to the strap or to the macro's M4 obstruction. The macros of
``sol_store``, ``ingest``, ``commit``, ``cnp``, ``prior_gen_mech`` and
``prior_gen_buffer`` are therefore placed by our own script (``syn/pnr/macro_place.tcl``), which the macro placer then finds fixed:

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
seconds. A figure that the run did not record is given as such. Run times
are only a guide.

Synthesis
~~~~~~~~~

.. csv-table::
   :header-rows: 1

   Target, Commit, Cells, Registers, Macros, Area, Macro area, Netlist slack, Layout estimate, Failing endpoints, Peak memory
   ``make synth``, f548f6d, "3,154,183", "709,102", 271, "1,001,358", "544,018", +118.7, +21, 0, 9.7 GB
   ``make synth-test``, f548f6d, "1,844,067", "378,057", 120, "585,682", "317,638", +12.3, +8, 0, 6.2 GB

Both runs meet the clock in the netlist timing and in the layout estimate.
They ran alone on the machine with eight threads, ``make synth`` in 6
minutes 30 seconds and ``make synth-test`` in 3 minutes 49 seconds. Their
latest paths:

- ``make synth``: in the netlist, the sequencer's rounds ahead into its
  round register (+118.7 ps, depth 20). In the layout estimate, the
  sequencer's state into the scoreboard's ``ahead_blocked_q``.
- ``make synth-test``: in the netlist, the input ``s_axis_syn_tdata`` into
  the parser's packet mask (+12.3 ps, depth 18), and between registers the
  row former's valid into the post-processor's row write (+24.8 ps, depth
  19). In the layout estimate, the schedule path's bank register into its
  stage 3 checks.

Netlist slack moves by 100 ps and more between runs whose changes lie
elsewhere, so a path that meets by little in one run can miss in the next.
The parser's packet mask kept +179.2 ps and the row write +148.1 ps in the
test build at commit 86a130c, with the same logic. Each run lists every
endpoint within 250 ps of the clock (``near.rpt``): 35 endpoints at full
size and 521 in the test build, where they lie in the packet mask (from
+12.3 ps), the post-processor's row and slot writes (from +24.8 ps), the
leg table's staged words (+147.1 ps), a schedule RAM's address
(+184.6 ps) and a boundary RAM's read in the commit walk (+195.8 ps).

Every path that missed the clock, or met it by a few picoseconds, in an
earlier run of the whole block is timed by name in both runs
(``syn/watched_paths.txt``), and each keeps more than the 100 ps asked:

.. csv-table::
   :header-rows: 1

   Path, ``make synth``, ``make synth-test``
   "ingest issue's pick (``rr_q``) onward", +286.6, "+1,274.6"
   "taken window into the sequence numbers (``seq_q``)", +491.1, +411.5
   "experiment cursor (``cur_idx_q``) onward", +850.5, +873.6
   "into the experiments (``exp_q``)", +519.2, +495.3
   "into the carry lookup register (``qry_*``)", +417.1, +480.2
   "ring's used count (``used_q``) onward", +703.3, +836.2
   "into the ring's room bits (``room_q``)", +319.8, +730.5
   "sequencer's round registers onward", +381.3, +231.0
   "into the sequencer's current record", +529.7, +573.2
   "schedule bank register (``bank_q``) onward", +649.6, +598.3
   "into the schedule path's stage 2 and 3 checks", +367.7, +286.8
   "into the register block's read data (``r_data_q``)", +418.5, +310.6
   "into the scheduler's head registers", +841.6, +814.1
   "into the DMA's table write register (``tbl_q``)", +348.6, +245.2

The DMA, the scheduler, the ingest, the VNU and the graph store, whose RTL
changed last, were synthesized alone again at their default sizes on the
release's sources. The other units keep their last runs below, and some of
them have changed since, so those rows are no figure of this release. Area
counts the macros,
which only the check-node processor (its check state) and the graph store
(its record pool) hold when synthesized alone.

.. csv-table::
   :header-rows: 1

   Target, Commit, Cells, Registers, Area, Netlist slack, Layout estimate, Failing endpoints, Peak memory
   ``make synth-cnp``, 10c45f7, "11,300", "2,653", "3,775", +56.8, +88, 0, 0.1 GB
   ``make synth-benes``, 10c45f7, "32,431", "5,378", "4,489", +627.8, +307, 0, 0.2 GB
   ``make synth-hazard_sb``, 10c45f7, "124,605", "20,482", "18,602", +257.9, +262, 0, 0.8 GB
   ``make synth-post_mem``, ae2b7ff, "850,082", "229,504", "123,724", +310.3, +594, 0, not recorded
   ``make synth-vnu``, 164ae61, "936,653", "231,210", "133,588", +136.1, +10, 0, 5.7 GB
   ``make synth-graph_store``, f548f6d, "350,458", "63,703", "141,773", +69.2, +8, 0, 2.7 GB
   ``make synth-dma``, b19f2d0, "2,626", 631, 376, +576.0, +567, 0, 0.1 GB
   ``make synth-sched``, b19f2d0, "15,796", "3,622", "2,880", +151.3, +100, 0, 0.2 GB
   ``make synth-ingest``, b19f2d0, "62,409", "14,239", "14,267", +263.3, +5, 0, 0.7 GB
   ``make synth-osd``, 31745c1, "216,774", "41,418", "32,525", +284.5, +129, 0, 1.5 GB
   ``make synth-osd_rows``, c10f8d4, "31,060", "5,209", "4,136", +731.0, +207, 0, 0.3 GB

At commit b19f2d0 the graph store and the VNU alone missed at inputs of
port pairs, by -25.3 ps from ``regs_gs_tmpl`` into the loader's check-state
sum and by -34.7 ps from ``regs_all_tbl`` into the leg table's staging, and
the VNU's layout estimate missed by 0 ps on its index walk's column output.
The loader now registers the template directory and the leg table the table
bus on entry, and the column output ORs the one-hot bank's fields. The graph
store's worst path alone is now the input ``conv_gs_stop`` into the
sequencer's active rounds (+69.2 ps), and its layout estimate
meets by 8 ps from ``eng_gs_issue_hold`` into the scoreboard's
``ahead_blocked_q``, an input that a unit alone takes at a third of the
cycle.

Layout
~~~~~~

Every unit was laid out from sources whose RTL and port constraints are
those of the release. The graph store's issue and record pool were laid out
from commit f548f6d, the loader and the VNU from commit 164ae61, and the
DMA, the ingest and the scheduler from commit b19f2d0. The schedule path was
laid out from commit 573202f, and the other units whose RTL or port
constraints changed in this release from commit b524292. The ten units
``benes``, ``hazard_sb``, ``post_mem``, ``conv``, ``relay``,
``bp_engine_pipe``, ``bp_engine_report``, ``sol_store``, ``prior_gen_lane``
and ``prior_gen_buffer`` keep their layouts of commit 0ebd921. Their RTL has
not changed since, and none of them has a port of the block or of a port
pair, the only ports whose constraints changed.
Cells are those of the unit's netlist before layout. Util. is the
utilization that the run reported. Run times are the flow's on eight cores,
and peak memory is that of the whole make call, the unit's synthesis
included.

.. csv-table::
   :header-rows: 1

   Target, Commit, Cells, Area, Util., WC setup, WC hold, BC setup, BC hold, DRC, Run time, Peak memory
   ``make pnr-reset_sync``, b524292, 5, 8, 1%, "+1,296.3", +26.3, "+1,369.1", +11.4, 0, 25, 0.4 GB
   ``make pnr-regs``, b524292, "22,944", "4,084", 53%, +57.1, +27.6, +162.5, +15.0, 0, 40, 0.6 GB
   ``make pnr-dma``, b19f2d0, "2,626", 462, 56%, +591.5, +18.0, +602.3, +14.6, 0, 38, 0.4 GB
   ``make pnr-ingest``, b19f2d0, "62,409", "15,500", 32%, +103.9, +34.0, +309.1, +8.0, 0, 79, 1.7 GB
   ``make pnr-sched``, b19f2d0, "15,796", "3,442", 51%, +332.7, +20.7, +431.8, +14.8, 0, 42, 0.5 GB
   ``make pnr-prior_gen_mech``, b524292, "15,254", "113,710", 31%, +129.5, +41.0, +189.4, +12.6, 0, 130, 2.1 GB
   ``make pnr-prior_gen_sched``, 573202f, "339,827", "242,527", 48%, +40.1, +15.7, +178.7, +35.4, 0, 769, 17.9 GB
   ``make pnr-prior_gen_lane``, 0ebd921, 491, 70, 51%, +154.4, +14.4, +775.7, +20.8, 0, 30, 0.4 GB
   ``make pnr-prior_gen_buffer``, 0ebd921, "9,949", "24,562", 31%, +820.2, +22.9, +978.4, +12.1, 0, 57, 0.9 GB
   ``make pnr-graph_store_pool``, f548f6d, "27,347", "36,083", 47%, +111.5, +32.4, +268.0, +8.9, 0, 67, 1.3 GB
   ``make pnr-graph_store_load``, 164ae61, "39,071", "7,529", 38%, +450.9, +17.8, +485.2, +20.9, 0, 84, 1.1 GB
   ``make pnr-graph_store_issue``, f548f6d, "195,601", "30,426", 52%, +195.0, +27.4, +335.6, +12.8, 0, 205, 4.0 GB
   ``make pnr-hazard_sb``, 0ebd921, "124,411", "21,937", 53%, +303.9, +19.4, +468.4, +19.7, 0, 140, 2.4 GB
   ``make pnr-post_mem``, 0ebd921, "146,166", "26,042", 56%, +732.7, +10.4, +933.5, +21.4, 0, 127, 2.4 GB
   ``make pnr-benes``, 0ebd921, "32,047", "5,072", 51%, +971.4, +19.7, "+1,107.1", +16.3, 0, 61, 0.8 GB
   ``make pnr-cnp``, b524292, "11,632", "4,176", 32%, +419.3, +48.5, +851.4, +12.6, 0, 40, 0.5 GB
   ``make pnr-vnu``, 164ae61, "168,710", "28,022", 54%, +87.6, +26.1, +246.2, +11.0, 0, 174, 3.1 GB
   ``make pnr-conv``, 0ebd921, 377, 64, 63%, +124.8, +26.4, +631.5, +25.0, 0, 33, 0.4 GB
   ``make pnr-relay``, 0ebd921, 196, 40, 60%, +274.5, +28.2, +481.2, +17.0, 0, 30, 0.4 GB
   ``make pnr-bp_engine_ctl``, b524292, "3,303", 736, 33%, +31.7, +26.8, +131.6, +18.5, 0, 42, 0.4 GB
   ``make pnr-bp_engine_pipe``, 0ebd921, "110,460", "19,035", 52%, +402.6, +25.8, +440.8, +13.2, 0, 88, 1.8 GB
   ``make pnr-bp_engine_report``, 0ebd921, 184, 47, 66%, "+1,153.2", +11.7, "+1,258.0", +24.6, 0, 26, 0.4 GB
   ``make pnr-commit``, b524292, "15,342", "85,230", 31%, +190.5, +20.1, +314.6, +13.1, 0, 89, 1.6 GB
   ``make pnr-sol_store``, 0ebd921, "2,409", "6,410", 19%, +811.0, +28.6, "+1,028.3", +23.1, 0, 45, 0.6 GB
   ``make pnr-osd``, b524292, "216,659", "36,193", 50%, +316.9, +31.2, +830.5, +13.7, 0, 280, 4.3 GB
   ``make pnr-osd_rows``, b524292, "30,107", "4,642", 50%, +34.5, +53.2, +157.2, +16.4, 0, 66, 0.7 GB

Every unit passes, with every net routed and no router fault. The delay line
(``bp_engine_pipe``) keeps its Benes control and bank addresses in flip-flop
stages and meets hold at both corners. The thinnest setup margins at WC are
those of the engine control (+31.7 ps), the post-processor's row former
(+34.5 ps), the schedule path (+40.1 ps), the record pool (+50.2 ps) and the
register block (+57.1 ps), and the thinnest hold margin is the ingest's at
BC (+8.0 ps).

The schedule path registers the table bus on entry. Without that register
the bus's pair share left 1.2 ns from the port to the write ports of its 64
RAM macros, placement pulled the unit toward its ports, and the slot select
from ``read_slot_q`` missed WC setup by -153.1 ps (``make
pnr-prior_gen_sched``, commit b524292).

The schedule path missed hold at WC by -12.2 ps in two runs with the hold
repair aimed at 10 ps (commits d780c65 and 7b770d2, the same result), at the
write data of a schedule RAM macro driven from the table bus input
``regs_all_tbl``. The repair after global routing had left that path at
+13.4 ps, and detailed routing took some 25 ps from it. Its repair now aims
at 40 ps (``syn/pnr/config.mk``), and the unit meets hold by +15.7 ps at WC
and +35.4 ps at BC.

The router warns in every unit that the outputs' minimum delays, which count
from the clock edge, and their maximums, which count from a register's clock
pin, may flatter slacks. Each is timed as given. We have not traced the
warning further, and Known issues lists it.

Layouts of a unit alone take the default port budgets around logic that sits
between two registers inside the block, so a slack at a port is a bound and
not the block's figure.

Equivalence
~~~~~~~~~~~

.. csv-table::
   :header-rows: 1

   Target, Commit, Netlist, Proof time, Result
   ``make eqcheck-pnr-reset_sync``, b524292, routed, 0, proved
   ``make eqcheck-pnr-regs``, b524292, routed, 7, "proved, unknowns free"
   ``make eqcheck-pnr-dma``, b19f2d0, routed, 1, proved
   ``make eqcheck-pnr-ingest``, b19f2d0, routed, 15, "proved, unknowns free"
   ``make eqcheck-pnr-sched``, b19f2d0, routed, 6, "proved, unknowns free"
   ``make eqcheck-pnr-prior_gen_mech``, b524292, routed, 4, "proved, unknowns free"
   ``make eqcheck-pnr-prior_gen_sched``, 573202f, routed, 255, proved
   ``make eqcheck-pnr-prior_gen_lane``, 0ebd921, routed, 1, proved
   ``make eqcheck-pnr-prior_gen_buffer``, 0ebd921, routed, 2, proved
   ``make eqcheck-pnr-graph_store_pool``, f548f6d, routed, 5, proved
   ``make eqcheck-pnr-graph_store_load``, 164ae61, routed, 6, "proved, unknowns free"
   ``make eqcheck-pnr-graph_store_issue``, f548f6d, routed, 72, "proved, unknowns free"
   ``make eqcheck-pnr-hazard_sb``, 0ebd921, routed, 50, "proved, unknowns free"
   ``make eqcheck-pnr-post_mem``, 0ebd921, routed, 18, "proved, unknowns free"
   ``make eqcheck-pnr-benes``, 0ebd921, routed, 5, proved
   ``make eqcheck-pnr-cnp``, b524292, routed, 3, proved
   ``make eqcheck-pnr-vnu``, 164ae61, routed, 50, proved
   ``make eqcheck-pnr-conv``, 0ebd921, routed, 1, proved
   ``make eqcheck-pnr-relay``, 0ebd921, routed, 0, proved
   ``make eqcheck-pnr-bp_engine_ctl``, b524292, routed, 2, "proved, unknowns free"
   ``make eqcheck-pnr-bp_engine_pipe``, 0ebd921, routed, 11, proved
   ``make eqcheck-pnr-bp_engine_report``, 0ebd921, routed, 0, "proved, unknowns free"
   ``make eqcheck-pnr-commit``, b524292, routed, 9, "proved, unknowns free"
   ``make eqcheck-pnr-sol_store``, 0ebd921, routed, 1, proved
   ``make eqcheck-pnr-osd``, b524292, routed, 92, "proved, unknowns free"
   ``make eqcheck-pnr-osd_rows``, b524292, routed, 7, proved

Every routed netlist of the layout table is proved equal to its RTL at the
commit of its layout, with eight threads. A unit's synthesis
keeps its intermediate netlists, and its proof uses them to match
registers. "Unknowns free" marks a proof whose reference held unknown values
(an index past the end of an array, for example), which the proof was free to
choose.

The netlists of the five units synthesized again are proved on the
release's sources. The other proofs of ``make synth-<unit>`` netlists are
those of the commits below, and several of those units have changed since,
so they are no figure of this release. The post-processor's solver and row
former have never been proved this way. Every gate of the block is in one of the
routed netlists above, and each of those is proved.

.. csv-table::
   :header-rows: 1

   Target, Commit, Netlist, Proof time, Result
   ``make eqcheck-synth-cnp``, 10c45f7, synthesized, 4, proved
   ``make eqcheck-synth-benes``, 10c45f7, synthesized, 6, proved
   ``make eqcheck-synth-hazard_sb``, 10c45f7, synthesized, 75, "proved, unknowns free"
   ``make eqcheck-synth-dma``, b19f2d0, synthesized, 2, proved
   ``make eqcheck-synth-post_mem``, 2f9eb81, synthesized, 249, "proved, unknowns free"
   ``make eqcheck-synth-vnu``, 164ae61, synthesized, 141, "proved, unknowns free"
   ``make eqcheck-synth-ingest``, b19f2d0, synthesized, 15, "proved, unknowns free"
   ``make eqcheck-synth-sched``, b19f2d0, synthesized, 8, "proved, unknowns free"
   ``make eqcheck-synth-graph_store``, f548f6d, synthesized, 113, "proved, unknowns free"
   ``make eqcheck-synth-osd``, none, synthesized, not run, not run
   ``make eqcheck-synth-osd_rows``, none, synthesized, not run, not run

Without its intermediate netlists, the proof of the full-size graph store
ended undecided after 2,100 s (``make eqcheck-synth-graph_store``, commit
ee019fa), with bits 1 to 6 of the issue's edge count
(``u_issue.p_edges_q``) open.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header-rows: 1

   Target, Commit, Test, Netlist, Run time, Result
   ``make gatesim``, f548f6d, ``top_registers``, "whole netlist of ``make synth-test``, 1,844,067 cells", 117 with its build, pass
   ``make gatesim``, f548f6d, ``top_smoke``, "whole netlist of ``make synth-test``, 1,844,067 cells", 54 with its build, pass
   ``make gatesim``, f548f6d, ``dir_relay_all_fail``, "whole netlist of ``make synth-test``, 1,844,067 cells", 75 with its build, pass
   ``make gatesim``, f548f6d, ``top_osd_directed``, "whole netlist of ``make synth-test``, 1,844,067 cells", 122 with its build, pass
   ``make gatesim-units GATE_TEST=top_smoke``, not recorded, ``top_smoke``, "eight unit netlists in the RTL test build", 179, pass
   ``make gatesim-units GATE_TEST=top_reset``, not recorded, ``top_reset``, "eight unit netlists in the RTL test build", 469, pass

``top_registers`` walks the registers four times, resets the block again,
writes the 4,536 table words of ``hp_small`` and decodes its 8 windows.
``top_smoke`` decodes 14 windows in 37 iterations, and
``dir_relay_all_fail`` decodes 6 windows of the bivariate-bicycle code with
every relay leg running and failing. ``top_osd_directed`` decodes 12
windows, 10 of which run the post-processor with growth (4 solved, 4 past a
limit and 2 failed, in 6,294 post-processor cycles). Every result matched the
reference model, the control outputs read ``1011010000`` (from
``s_axis_syn_tready`` to ``irq``) in the first cycle out of reset, and no
assertion of ``tb_xcheck`` failed. The four runs ran one at a time, alone
on the machine, on the netlist of the ``make synth-test`` run of the
Synthesis table. A run without delays does not check timing.

``make gatesim-units`` was not run on the sources of this release. In its
last runs, both tests found every handshake output and ``irq`` known from the
first cycle out of reset and every AXI channel field known while its valid
was high. ``top_reset`` resets the block again in the middle of its traffic.

Open items
----------

- The layout estimates of ``make synth`` and ``make synth-test`` meet by a
  few picoseconds (see Results). The unit layouts that hold those paths meet
  with more, but a change elsewhere may move them past the clock.
- ``make synth-<unit>`` and the proofs of those netlists were run on the
  release's sources for five units only, ``make gatesim-units`` was not run
  on them, and the post-processor's solver and row former have no proof of
  their synthesized netlists. ``make eqcheck`` as a whole was therefore not
  run at one commit.
- The router's warning on the outputs' minimum and maximum delays, which
  count from different references, has not been traced.
- A unit alone takes the default budget of a third of the cycle at ports
  with logic on both sides, so its layout does not bound such a path.
- With the block's own inputs on the clock edge, the hold repair pads the
  commit's paths from ``m_axis_res_tready`` far past their need, and their
  setup margin moved from -51.1 ps to +105.4 ps between two layouts whose
  constraints differed only in the pairs' shares (``make pnr-commit``,
  commits a5c809a and 6489fc1, see Known issues).
- The shares of the port pairs for the wire between two units rest on
  estimated lengths and, past 0.5 mm, on repeaters that only the assembly of
  the block can place.
