Synthesis
=========

We synthesize the block at the slow corner of the ASAP7 platform (RVT cells,
SS libraries) and time the netlist against a 450 MHz clock (2,222 ps). The
constraints are in ``syn/lbv.sdc``, and the command lines are in ``tools/``,
whose README tells where each run writes its netlist and reports. Registers
keep the polarity of their RTL signals, so that the netlist can later be
proved equivalent register by register. The block is laid out unit by unit
(see Layout).

Constraints
-----------

- One clock ``clk`` of 2,222 ps, with 60 ps of setup and 20 ps of hold
  uncertainty until the clock tree exists.
- Every data port has a maximum delay of a third of the period (733 ps) outside
  the block, and a minimum of 40 ps at inputs and 10 ps at outputs. Inputs are
  driven by a BUFx2 cell and outputs drive 2 fF.
- The minimums of ``lbv_top`` count from the clock edge at its ports. A unit
  alone takes its input minimums against a virtual clock ``clk_neighbour`` of
  the same period, which layout aligns to the arrival of the clock at the
  unit's own registers (see Layout).
- ``rst_n`` gets the same delays but is a false path, and so are the
  asynchronous clear pins, because the reset net is not buffered before
  placement. Paths from the synchronized reset into data logic (the port
  handshakes) are timed.

A unit synthesized or laid out alone takes the same maximum delays, with two
exceptions. The table bus (``regs_all_tbl`` and ``regs_all_tbl_valid``), the
issue hold (``eng_gs_issue_hold``), the graph store's template directory
(``regs_gs_tmpl``) and the slot half of the prior generator's schedule path
(``rd_half``) come straight from a register in the block (the register
block's bus register, the engine control, the register block's directory
registers and the prior generator's stage 1 register), so a unit alone gives
these inputs a maximum delay of 150 ps, the clock-to-output of a flip-flop at
the slow corner into about 12 fF. The schedule path of the prior generator
alone also takes its slot numbers (``rd_slot``) at 250 ps, because they come
straight from the mechanism RAM (218 ps clock to output in the platform's
model), and gives its slot value outputs (``rd_idle_*`` and
``rd_transport_*``) 200 ps, because inside the prior generator they pass only
the mechanism kind select before the stage 2 registers. The ports of
``lbv_top`` are not among them and keep a third of the period. For the other ports that another
unit drives from a register, the budget is still pessimistic, so we also give
each unit's worst register-to-register path.

Memories
--------

Every run defines ``LBV_ASAP7_MACROS`` and reads the tiling modules of
``rtl/lbv_asap7.f``, so the netlist holds the RAM macros that the layout will
place. An array of up to 4,096 bits is built from flip-flops, as in the shipped
netlist (a posterior bank holds 1,760 bits and a memory-value bank 1,600). A
larger array is tiled from the platform's register files and RAMs (see the
architecture note), and a run stops if such an array is still built from
flops. The timing and area of the macros come from their Liberty models in the
ASAP7 platform of OpenROAD-flow-scripts. Our behavioural macro models are for
simulation only and are not read.

Compared with the earlier runs, which cut every array over 4,096 bits to one
word:

- The tile enable decode, the row select, the read hold of the tiling and the
  fan-out of each address and write word to its tiles are built and timed.
- Read data leaves a macro 218 ps after the clock and passes the row select
  and the hold multiplexer before its reader, where it used to leave a
  flip-flop. A macro input needs 50 ps of setup.
- Cells and area count the macros.

The platform's macro models give every size the same clock-to-output delay and
setup, at a typical corner (0.7 V, 25 C) only, while the cells are timed at the
slow corner. Paths at macro pins are therefore only as good as those models.

Results before the section on the macro mapping were taken on the cut build
and leave the macros out of cells and area.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Design
     - Sizes
   * - ``make synth``
     - ``lbv_top``
     - full size
   * - ``make synth-test``
     - ``lbv_top``
     - test build
   * - ``make synth-<unit>``, ``make synth-units``
     - ``lbv_cnp``, ``lbv_benes``, ``lbv_hazard_sb``, ``lbv_post_mem``,
       ``lbv_vnu``, ``lbv_graph_store``, ``lbv_dma``, ``lbv_sched``,
       ``lbv_ingest``, each alone
     - default parameters

A run fails when the netlist timing or the layout estimate of synthesis shows
negative setup slack. The netlist timing uses an ideal clock and leaves wide
nets unbuffered, except that synthesis builds buffer trees on a net that
reaches 16 or more register or macro data pins. The layout estimate adds
wires, the clock tree and buffers.

Results
-------

All figures are for the sources at commit 08070ab. Slacks are in ps at the slow
corner and area is in square micrometres. Depth counts the cells on the path.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Registers
     - Area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth``
     - 2,357,831
     - 572,484
     - 337,980
     - -189
     - +84
     - 204
   * - ``make synth-test``
     - 1,097,648
     - 268,357
     - 159,707
     - -224
     - +3
     - 695
   * - ``make synth-cnp``
     - 11,523
     - 2,699
     - 1,597
     - +41
     - +234
     - 0
   * - ``make synth-benes``
     - 32,431
     - 5,378
     - 4,489
     - +628
     - +307
     - 0
   * - ``make synth-hazard_sb``
     - 160,999
     - 22,807
     - 22,232
     - -562
     - -590
     - 1
   * - ``make synth-post_mem``
     - 840,319
     - 228,224
     - 122,850
     - +346
     - +653
     - 0
   * - ``make synth-vnu``
     - 899,220
     - 222,273
     - 127,233
     - +42
     - +42
     - 0
   * - ``make synth-graph_store``
     - 360,092
     - 62,902
     - 50,465
     - -277
     - +49
     - 325

The worst path of each run, and its worst path between two registers:

.. list-table::
   :header-rows: 1

   * - Target
     - Worst path (start, end)
     - Slack
     - Depth
     - Worst register path (start, end)
     - Slack
     - Depth
   * - ``make synth``
     - ``s_axis_syn_tdata[0]``, ``u_ingest.u_parse.evt_mem_q[153]``
     - -189
     - 17
     - ``u_bp_engine.u_graph_store.u_load.walk_round_q[3]``,
       ``u_bp_engine.u_graph_store.u_load.row_sum_q[17]``
     - -40
     - 41
   * - ``make synth-test``
     - the register path
     - -224
     - 40
     - ``u_ingest.u_window.cur_idx_q[3]``, ``u_ingest.u_window.cur_start_q[63]``
     - -224
     - 40
   * - ``make synth-cnp``
     - ``regs_cnp_alpha[1]``, ``scaled_t13[15]``
     - +41
     - 24
     - ``stage_ctl[6][12]``, ``lane_pipe[7][157]``
     - +705
     - 23
   * - ``make synth-benes``
     - ``src_benes_valid``, ``data_s1[384]``
     - +628
     - 5
     - ``valid_s2``, ``benes_dst_data[1224]``
     - +1,038
     - 6
   * - ``make synth-hazard_sb``
     - ``gs_sb_issue_addr[529]``, ``sb_gs_clear``
     - -562
     - 22
     - ``line_ptr_q[0]``, ``u_line.mem[0][174]``
     - +1,611
     - 6
   * - ``make synth-post_mem``
     - ``vnu_pm_rd_word[824]``, ``g_bank[103].u_ram.rd_data[5]``
     - +346
     - 14
     - ``g_bank[49].u_ram.mem[105][7]``, ``g_bank[49].u_ram.rd_data[7]``
     - +1,561
     - 14
   * - ``make synth-vnu``
     - ``eng_vnu_rd_bank[87]``, ``g_term.g_memory[9].u_memory.rd_data[3]``
     - +42
     - 12
     - ``g_term.u_legs.run_words[657]``, ``term_s2[1059]``
     - +653
     - 23
   * - ``make synth-graph_store``
     - ``regs_gs_cfg[850]``, ``u_load.word_sum_q[13]``
     - -277
     - 24
     - ``u_load.walk_round_q[2]``, ``u_load.word_sum_q[13]``
     - -87
     - 33

Failing paths of ``make synth``, grouped by start and end register:

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Worst slack
     - Endpoints
   * - ``s_axis_syn_tdata``
     - ``u_ingest.u_parse.evt_mem_q``
     - -189
     - 90
   * - ``s_axis_syn_tdata``
     - ``u_ingest.u_parse.expected_q``
     - -46
     - 110
   * - ``s_axis_syn_tdata``
     - ``u_ingest.u_parse.evt_wr_ptr_q``
     - -43
     - 1
   * - ``u_bp_engine.u_graph_store.u_load.walk_round_q``
     - ``u_bp_engine.u_graph_store.u_load.row_sum_q``
     - -40
     - 1
   * - ``u_ingest.u_window.cur_idx_q``
     - ``u_ingest.u_window.cur_start_q``
     - -24
     - 1
   * - ``u_ingest.u_window.cur_idx_q``
     - ``u_ingest.u_window.cur_base_q``
     - -15
     - 1

``make synth-test`` fails on the same ingest and loader paths, and also in
the issue sequencer of the graph store (``u_seq.round_q`` to
``u_seq.cursor_q``, -152 ps at 280 endpoints), in the ingest window
(``u_parse.evt_rd_ptr_q`` to ``u_window.exp_q``, -156 ps) and in the ring's
read stage (``u_parse.evt_rd_ptr_q`` to ``u_ring.*_s1``, down to -75 ps).
Its ``build/synth/top_test/failing.rpt`` lists every endpoint.

Reading the results
-------------------

- The engine datapath closes. The Benes network, the check-node processor,
  the posterior banks and the variable-node update meet 2,222 ps alone, with
  a third of the cycle spent outside each port. Their tightest paths start at
  a port (the CNP's alpha scaling and the VNU's bank read address), so they
  have more room inside the engine, where those ports come from registers.
- The hazard scoreboard alone fails only on its path from the issued
  addresses to ``sb_gs_clear``, which is combinational by design because the
  clear answers in the same cycle. Inside the block both ends are registers of
  the graph store, and no endpoint of the issue logic fails in ``make synth``.
- The graph store loader maps the round counter to a position, looks up the
  template of the context and adds its words, rows and check-state words to the
  running sums, all in one cycle (33 to 41 cells). It misses by 40 to 87 ps and
  needs another register stage in that walk.
- The ingest takes ``s_axis_syn_tdata`` through 17 cells into its parse
  registers. It misses by 189 ps under the port budget and should register the
  beat first. Its window start and base sums (40 cells) miss by up to 224 ps
  in the test build.
- The layout estimate meets the clock at the top level because it buffers
  the wide nets that the netlist timing leaves alone. Both must show positive
  slack before the target passes.

Second attempt
--------------

The ingest and the graph store were then changed at the paths above: the
ingest checks a header against every context at once and starts its window
and ring cycles from registers, and the graph store's loader walks the window
in two stages while its sequencer keeps a last-record flag per round. Runs on
the changed units gave these results.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make synth-test``
     - no failing endpoint in the ingest (worst input path +127 ps); the run
       still fails with 1,204 endpoints, worst -152 ps in the schedule path of
       the prior generator (``u_prior_gen.u_sched``, idle LLR and parity
       registers)
   * - ``make synth-graph_store``
     - the loader and sequencer paths pass (worst register path +53 ps); the
       unit still fails by -83 ps on the path from the write-stage ports
       through the scoreboard clear into the issue registers

``make synth`` was not rerun at full size after these changes.

Scoreboard look-ahead and prior generator stages
------------------------------------------------

We then took the remaining engine paths apart. The scoreboard now looks up the
group of the next cycle's check one cycle early and registers the result, so
the slot selection and the 256-way OR end in a register and the clear is a
register gated by the check (see the architecture note). Its private copy of
the issued bank addresses is gone, and the write look-ahead comes from the
engine's bank-address delay buffer at t+17 and t+18. The prior generator
splits the slope product over two stages and reports a table parity error
from the stage after the check that found it.

On the parent commit (3b5e591), ``make synth-test`` failed by -63.9 ps at 12
endpoints, all in the prior generator: the PWL parity report
(``stage2_pwl_index_q`` to ``parity_entry_q``) and the slope product
(``stage3_slope_q`` to ``stage4_product_q``). The runs below are for the
sources at commit 5bca138.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Registers
     - Area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth``
     - 2,638,357
     - 594,210
     - 379,321
     - -130
     - +3
     - 24
   * - ``make synth-test``
     - 1,430,261
     - 289,822
     - 204,749
     - -65
     - +16
     - 199
   * - ``make synth-cnp``
     - 11,523
     - 2,699
     - 1,597
     - +41
     - +234
     - 0
   * - ``make synth-benes``
     - 32,431
     - 5,378
     - 4,489
     - +628
     - +307
     - 0
   * - ``make synth-hazard_sb``
     - 124,605
     - 20,482
     - 18,602
     - +258
     - +262
     - 0
   * - ``make synth-post_mem``
     - 840,319
     - 228,224
     - 122,850
     - +346
     - +653
     - 0
   * - ``make synth-vnu``
     - 899,424
     - 222,273
     - 127,245
     - +62
     - +32
     - 0
   * - ``make synth-graph_store``
     - 328,974
     - 60,627
     - 47,804
     - -39
     - +16
     - 11

What the runs show:

- The scoreboard alone meets the clock. Its worst path runs from the
  look-ahead address port through the slot selection and the OR into
  ``ahead_blocked_q`` (+258 ps under the port budget, 20 cells), and its worst
  register path from the pending bits to the same register (+1,205 ps, 21
  cells). Without the address copy it has 36,000 fewer cells and 3,600 square
  micrometres less area.
- A first version chose the looked-up group with the stop from convergence
  among its inputs, and ``make synth-graph_store`` failed by -68.5 ps on the
  path from the ``conv_gs_stop`` port through that choice into the lookup.
  The choice now leaves the stop out, the record entering the issue register
  is applied after the OR, and the two FIFO entries after the head have
  pointers of their own. The results above are for that version.
- In the test build no endpoint of the scoreboard, the issue registers or the
  prior generator fails. The layout estimate's latest path is the lookup, from
  the record FIFO's read pointer to ``ahead_blocked_q``, with 16 ps to spare.
- The test build now fails in the ingest, on paths that were not changed and
  had no failing endpoint in the run on the parent commit:
  ``u_parse.evt_head_q`` to ``u_window.exp_q`` (-64.6 ps, 133 endpoints),
  ``u_window.cur_idx_q`` to ``u_ring.cbuf_valid_q`` (-16.5 ps, 2) and
  ``u_window.cur_idx_q`` to the ring RAM's read register (-5.5 ps, 64).
- The graph store alone fails only in its issue sequencer, from
  ``u_seq.round_q`` through the round's cursor and the pool's group-last bit
  to ``u_seq.active_q`` (-38.9 ps at 11 endpoints, 30 cells), and by -5.9 ps
  from the table bus port to the same registers. The sequencer was not
  changed, and its worst path passed at +53 ps in the second attempt.
- At full size every failing endpoint is in one group, from the scheduler's
  ring-free output ``u_sched.sch_ing_free`` to the ring's count of used beats
  ``u_ingest.u_ring.used_q`` (-130.3 ps at 24 endpoints, 31 cells through two
  adders). That path was not changed here. The ingest's input paths, which
  failed the first full-size run, now pass (worst +126 ps). The layout
  estimate meets the clock with 3 ps to spare, and its latest path is the
  scoreboard lookup from the record FIFO's read pointer to
  ``ahead_blocked_q``, so the lookup has little margin left at 160 words per
  bank.

Ingest ring, window and issue sequencer
---------------------------------------

We then redesigned the three paths that still failed on commit 5bca138. The
clock was not changed.

- The ingest ring applies a scheduler free in the cycle after it arrives. Its
  distance is formed on arrival and checked against the used count a cycle
  later, with a forward from a free of the same context still waiting.
- The ring passes each committed round, truncation and abort to the window
  from registers, a cycle later than before, and a waiting carry is held for
  that cycle so that its lookup sees the event. The head's room check compares
  the used count with the room left instead of adding the round first.
- The window compares a carry's tag in both entries before the entry select.
- The issue sequencer keeps the current record and its end flag in registers,
  so the pool's group-last lookup starts at a register. The record after a
  group is picked one-hot from the round cursors without group-last.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Registers
     - Area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth-graph_store``
     - cee48e0
     - 330,608
     - 60,638
     - 47,960
     - +90
     - +21
     - 0
   * - ``make synth-test``
     - 74d8701
     - 1,430,263
     - 289,928
     - 204,892
     - +19
     - +8
     - 0
   * - ``make synth``
     - 01c11b7
     - 2,644,006
     - 594,318
     - 379,594
     - -84
     - +10
     - 4
   * - ``make synth``
     - 74d8701
     - 2,643,565
     - 594,318
     - 379,747
     - -60
     - +9
     - 2

What the runs show:

- The first version of the ring change moved only the free and the room
  check. ``make synth-test`` then failed by -68.3 ps at 17 endpoints from
  ``u_parse.evt_head_q`` into ``u_window.exp_q``, through the commit select
  (72 loads) and the window's update enables. With the events registered the
  ingest has no failing endpoint in the test build.
- The sequencer's record copy alone passed the unit run (+124 ps on the
  register path into ``round_ends_q``), but in the test build at commit
  01c11b7 the path from ``round_q`` through the binary round select into
  ``round_ends_q`` failed by -70.0 ps. The one-hot pick closes it. The carry
  lookup from ``u_window.cur_idx_q`` into ``u_ring.cbuf_valid_q`` failed by
  -24.1 ps in the same run and passes with the tag compare moved.
- The test build's worst path is now the convergence check, from
  ``u_vnu.vnu_conv_flip`` to ``u_conv.converged_q`` (+18.7 ps, 41 cells). The
  layout estimate's latest path is the sequencer's, from the issue buffer
  flag to ``round_ends_q``, with 8 ps to spare.
- In the graph store alone the worst register path is the scoreboard lookup
  into ``ahead_blocked_q`` (+89.6 ps), and the worst port path +109 ps.
- At full size the ring free no longer fails. On commit 74d8701 the worst
  register path passes (+88.0 ps, from ``u_window.cur_idx_q`` to
  ``u_ring.cbuf_valid_q``), and so it did on 01c11b7 (+45.9 ps). Both runs
  fail instead on a port path that passed before and that we did not change,
  from ``m_axi_rvalid`` through the DMA's word count decrement into
  ``u_dma.words_left_q`` (-59.9 ps at 2 endpoints on 74d8701, -83.7 ps at 4
  on 01c11b7). Synthesis built that decrement as a ripple chain of carry
  cells with the word load on its carry input. The layout estimate meets the
  clock with 9 ps to spare, on the scoreboard lookup into
  ``ahead_blocked_q``.

DMA
---

``make synth-dma`` was run on the sources at commit 27851c7, the DMA that
writes one beat per cycle without a beat buffer. It meets the clock alone,
with the usual port budgets.

.. list-table::
   :header-rows: 1

   * - Cells
     - Registers
     - Area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - 2,633
     - 614
     - 372
     - +562
     - +619
     - 0

The worst register path runs from the lane-0 word (``word_q``) through the
lane step into the table-write register (+562 ps, 31 cells). The worst port
path is the request valid into the burst counter's clear (+801 ps, 7 cells).
Behind the R channel ports there is only the beat register's load enable, the
address valid and the two-bit burst count. Two earlier versions of
the same change failed or came close in this run. With the beat count added
up from the request ports, the path from ``dq_dma_req_valid`` into
``beats_left_q`` failed by -138.5 ps at 7 endpoints, because synthesis shared
that adder with the counter's decrement as one ripple chain behind the select.
With the count added up one cycle later but still loaded through the same
select, the path from ``start_q`` passed with +29.7 ps. The counters are now
loaded from a registered count.

Macro mapping
-------------

Synthesis then read the macro-mapped build (see Memories). Both runs below are
for the sources at commit b7fa8bf. Area counts cells and macros together, and
the macro columns give the macros' share.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Registers
     - Macros
     - Area
     - Macro area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth``
     - 2,783,928
     - 605,400
     - 1,877
     - 1,035,818
     - 640,052
     - -265
     - +52
     - 45
   * - ``make synth-test``
     - 1,552,811
     - 310,428
     - 1,184
     - 581,142
     - 360,186
     - -356
     - +62
     - 16

The worst paths of ``make synth``, with the worst path into a macro pin and out
of a macro:

.. list-table::
   :header-rows: 1

   * - Group
     - Start
     - End
     - Slack
     - Depth
   * - register to register
     - ``u_ingest.u_issue.job_q[353]``
     - ``u_ingest.u_issue.job_q[288]``
     - -265.3
     - 32
   * - input to register
     - ``m_axi_rvalid``
     - ``u_dma.credits_q[5]``
     - -110.2
     - 15
   * - register to output
     - ``u_regs.ctx_q[137]``
     - ``s_axis_syn_tready``
     - +639.6
     - 8
   * - into a macro
     - ``u_ingest.u_window.cur_idx_q[1]``
     - read enable of a ring RAM tile (``u_ingest.u_ring.u_ring_ram``)
     - +172.8
     - 26
   * - out of a macro
     - a mechanism RAM tile (``u_prior_gen.g_mech[14].u_mech_ram``)
     - ``u_prior_gen.slot_bad_q``
     - +584.1
     - 21

Failing paths of ``make synth``, grouped by start and end register:

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Worst slack
     - Endpoints
   * - ``u_ingest.u_issue.job_q``
     - ``u_ingest.u_issue.job_q``
     - -265.3
     - 6
   * - ``u_bp_engine.u_vnu.u_sweep.signs_s2``
     - ``u_bp_engine.u_vnu.u_sweep.g_weight.group_s3``
     - -172.5
     - 21
   * - ``m_axi_rvalid``
     - ``u_dma.credits_q``
     - -110.2
     - 3
   * - ``u_sched.head_deadline_q``
     - ``u_sched.pick_ctx_q``
     - -64.0
     - 3
   * - ``u_ingest.u_window.cur_idx_q``
     - ``u_ingest.u_ring.cbuf_valid_q``
     - -46.4
     - 12

``make synth-test`` fails on the same job sums in the ingest (-248.0 ps at 5
endpoints), on ``m_axi_rvalid`` into the DMA's ``credits_q``, ``fifo_count_q``
and ``fifo_full_q`` (-355.7 ps at 8), on the scheduler's pick (-106.1 ps at 2)
and on the graph store's issue sequencer, from ``u_seq.round_q`` to
``u_seq.round_ends_q`` (-40.2 ps at 1, 24 cells).

The macros of ``make synth``:

.. list-table::
   :header-rows: 1

   * - Memory
     - Macro
     - Count
   * - prior generator schedule, 32 banks
     - 128 x 64 register file
     - 1,024
   * - prior generator mechanisms
     - 128 x 64 register file
     - 256
   * - commit columns
     - 128 x 64 register file
     - 256
   * - prior tiles
     - 128 x 64 register file
     - 64
   * - check state
     - 128 x 64 register file
     - 64
   * - graph records
     - 256 x 256 RAM
     - 54
   * - commit observables and boundaries
     - 128 x 64 register file
     - 64
   * - bank address delay
     - 32 x 46 register file
     - 26
   * - solution buffers
     - 128 x 64 register file
     - 20
   * - Benes delay
     - 32 x 46 register file
     - 19
   * - scheduler jobs
     - 32 x 46 register file
     - 8
   * - ingest ring, job information and carries
     - 128 x 64 register file
     - 18
   * - prior generator schedule directory
     - 128 x 64 register file
     - 4

What the runs show:

- Every path at a macro pin meets the clock. In the test build the latest
  path into a macro has +382.4 ps and the latest out of one +441.7 ps.
- A first run with the mapping but without buffer trees failed by -4,034.9 ps
  at 812 endpoints, 778 of them macro address pins. An address that an adder
  forms reached 32 tiles of the commit's boundary RAM unbuffered, and the
  same happened at the schedule banks, the graph record pool (54 tiles) and
  the bank address delay, whose pointer drives 26 tiles. The layout estimate
  of that run met the clock (+57 ps) because it buffers those nets. With
  trees on nets to 16 or more data pins no macro pin fails.
- The abort hold path from the register write decode to
  ``s_axis_syn_tready`` meets the clock. The latest path to that port starts
  at a context register.
- The DMA port path from ``m_axi_rvalid`` now fails into ``credits_q``, and
  ``words_left_q`` passes. The DMA is being rewritten elsewhere and was not
  changed here.
- The other four groups are in the ingest, the sweep of the variable-node
  update and the scheduler, which have all changed since commit 74d8701 and
  are being changed on other branches, so they were left as they are. Each
  starts at a register or inverter that drives 16 to 46 gates, which the
  netlist timing leaves unbuffered (about 410 ps at ``job_q[353]`` and at
  ``signs_s2``), and goes on through ripple adders: the ingest's job sums (two
  chains of 15 full adders), the sweep's weight sums, the scheduler's deadline
  compare (51 cells) and the window's index sum into the carry valid bits.
- The layout estimate's latest path is the scoreboard lookup, from the issue
  buffer's read pointer to ``ahead_blocked_q``.
- The schedule banks of the prior generator hold 25-bit words in register
  files 64 bits wide, so their 1,024 macros take 281,793 square micrometres,
  44% of the macro area.

``make synth-units`` passes on the same commit. Only the check-node processor
(its check state) and the graph store (its record pool) hold macros when
synthesized alone.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Registers
     - Macros
     - Area
     - Macro area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth-cnp``
     - 11,300
     - 2,653
     - 8
     - 3,775
     - 2,202
     - +57
     - +88
     - 0
   * - ``make synth-benes``
     - 32,431
     - 5,378
     - 0
     - 4,489
     - 0
     - +628
     - +307
     - 0
   * - ``make synth-hazard_sb``
     - 124,605
     - 20,482
     - 0
     - 18,602
     - 0
     - +258
     - +262
     - 0
   * - ``make synth-post_mem``
     - 840,319
     - 228,224
     - 0
     - 122,850
     - 0
     - +346
     - +653
     - 0
   * - ``make synth-vnu``
     - 919,253
     - 227,891
     - 0
     - 130,798
     - 0
     - +118
     - +46
     - 0
   * - ``make synth-graph_store``
     - 329,215
     - 57,968
     - 54
     - 195,962
     - 148,602
     - +19
     - +12
     - 0
   * - ``make synth-dma``
     - 15,993
     - 4,488
     - 0
     - 2,383
     - 0
     - +110
     - +21
     - 0

.. list-table::
   :header-rows: 1

   * - Target
     - Worst path (start, end)
     - Slack
     - Depth
     - Worst register path (start, end)
     - Slack
     - Depth
   * - ``make synth-cnp``
     - ``regs_cnp_alpha[1]``, ``scaled_t13[7]``
     - +56.8
     - 20
     - ``g_cs_ram[1].u_cs_ram.g_macro.u_macro.rd_en_q``, ``r_old_t6[37]``
     - +312.8
     - 18
   * - ``make synth-benes``
     - ``src_benes_valid``, ``data_s1[384]``
     - +627.8
     - 5
     - ``valid_s2``, ``benes_dst_data[1224]``
     - +1,037.6
     - 6
   * - ``make synth-hazard_sb``
     - ``gs_sb_ahead_addr[2198]``, ``ahead_blocked_q``
     - +257.9
     - 20
     - ``pending_q[4622]``, ``ahead_blocked_q``
     - +1,204.8
     - 21
   * - ``make synth-post_mem``
     - ``vnu_pm_rd_word[824]``, ``g_bank[103].u_ram.rd_data[5]``
     - +346.2
     - 14
     - ``g_bank[49].u_ram.g_flops.mem[105][7]``, ``g_bank[49].u_ram.rd_data[7]``
     - +1,561.1
     - 14
   * - ``make synth-vnu``
     - ``eng_vnu_wr_tag``, ``vnu_pm_wr_data[11]``
     - +118.0
     - 2
     - ``u_sweep.g_weight.first_s4``, ``u_sweep.vnu_eng_weight[22]``
     - +319.9
     - 28
   * - ``make synth-graph_store``
     - ``regs_gs_tmpl[704]``, ``u_load.record_over_q``
     - +19.2
     - 21
     - ``u_issue.u_seq.round_q[0]``, ``u_issue.u_seq.round_ends_q``
     - +65.2
     - 25
   * - ``make synth-dma``
     - ``m_axi_rvalid``, ``credits_q[5]``
     - +110.0
     - 17
     - ``next_addr_q[4]``, ``next_addr_q[31]``
     - +628.3
     - 32

The check-node processor's worst register path now starts at the read flag of
its check-state tiling and runs through the hold multiplexer (+312.8 ps). The
graph store alone keeps +19.2 ps on its template port and +65.2 ps on the
sequencer's path into ``round_ends_q``, which fails by -40.2 ps in the test
build. The other units hold no macro, and their figures match those of the
cut build, but for the VNU, whose sources have changed since.

Ingest sums, scheduler pick and bank forward
--------------------------------------------

``make synth`` on commit eea3eb1 failed by -314.5 ps at 124 endpoints (total
-5,885 ps), while its layout estimate met the clock with 52 ps to spare. It
took 24 minutes to the netlist and 35 minutes with its reports on two
threads, with a peak of 7.2 GB. The machine's out-of-memory killer ended it
after its last report, before its closing slack line, so the figures below
come from its reports.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Registers
     - Macros
     - Area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth``
     - eea3eb1
     - 2,849,314
     - 614,389
     - 1,873
     - 1,042,841
     - -314.5
     - +52
     - 124

Its failing endpoints fall into four groups:

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Worst slack
     - Endpoints
   * - ``u_ingest.u_issue.job_q[354]`` (context)
     - ``u_ingest.u_issue.job_q`` (deadline)
     - -314.5
     - 7
   * - ``u_sched.head_deadline_q``
     - ``u_sched.pick_ctx_q``
     - -257.3
     - 3
   * - ``u_bp_engine.u_vnu.u_sweep.signs_s2``
     - ``u_bp_engine.u_vnu.u_sweep.g_weight.group_s3``
     - -123.2
     - 26
   * - ``u_bp_engine.u_post_mem.g_bank[].forward_hit_q``
     - ``g_bank[].u_ram`` write data and ``forward_data_q``
     - -63.7
     - 88

We changed three of these paths. The sweep's weight sums are being changed
elsewhere and were left as they are.

- Ingest: the deadline sum began at the context field of the job, which
  selects one of eight budgets. Its inverter and the OR gate after it drove
  15 and 34 gates unbuffered, so the select was reached 799 ps after the
  clock, and the path went on through a 32-bit ripple chain. The budget is now
  registered with the cycle stamp when the window is taken, and the deadline
  is added in two halves over two cycles, so a job is offered one cycle
  later. ``BUDGET`` cannot change while its context is enabled, so the
  deadline is the same.
- Scheduler: every pair of queue heads is compared in one cycle (one
  subtractor and an equality check per pair) and the 28 outcomes are
  registered where the heads used to be. The tree then picks a context
  number by those bits. Picks happen in the same cycles as before and in the
  same order.
- Posterior banks: the forward select register reached all eleven bits of a
  bank's read data, in front of the restart sweep's product, sum and
  saturation. Two registers per bit now hold whether the bit reads as one
  and whether the RAM bit is kept, so the read data is one AND-OR from
  registers of a single load.

A first version of the scheduler (commit a099aec) cut the old tree after its
first level. Synthesized alone with the commands of ``make synth-sched``, it
failed by -21.6 ps from the queue pointers into the
first-level registers (46 cells), and the layout estimate met the clock by
2 ps on the two levels after them, because each node still selected a whole
deadline. A first version of the ingest (commit e7c816c) added the registered
budget in one cycle, and with the commands of ``make synth-ingest`` it met
the clock with 8 ps to spare in the layout estimate on that sum.

Runs on the changed sources, each with the commit it measured:

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Registers
     - Area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth-sched``
     - 16fd38d
     - 14,809
     - 3,259
     - 2,716
     - +7.9
     - +10
     - 0
   * - ``make synth-ingest``
     - 16fd38d
     - 37,202
     - 9,332
     - 10,726
     - +76.2
     - +10
     - 0
   * - ``make synth-post_mem``
     - ae2b7ff
     - 850,082
     - 229,504
     - 123,724
     - +310.3
     - +594
     - 0
   * - ``make synth-graph_store``
     - 16fd38d
     - 335,770
     - 57,969
     - 197,174
     - -224.7
     - +13
     - 1,190
   * - ``make synth-graph_store``
     - 2d9dfe3
     - 340,061
     - 58,207
     - 197,492
     - -158.3
     - +34
     - 1
   * - ``make synth-vnu``
     - 16fd38d
     - 951,773
     - 226,610
     - 133,520
     - -163.7
     - -153
     - 1,971

The same scheduler and ingest on commit eea3eb1, with the same commands,
failed alone: the scheduler by -90.4 ps at 269 endpoints (its worst path from
the ``ing_sch_job`` port into ``entry_aborted_q``, and +22.6 ps on the pick
from ``head_deadline_q`` to ``pick_ctx_q``, 55 cells), and the ingest by
-170.4 ps at 13 endpoints, from the ``regs_ing_cfg`` port through the budget
select into the deadline, with 0 ps to spare in the layout estimate.

What the runs show:

- The scheduler's pick now starts at the registered outcomes, and its latest
  path is the pair compare, from ``rd_ptr_q`` through the head select and one
  subtractor into ``low_first_q`` (+38.5 ps, 34 cells; +10 ps in the layout
  estimate). Its worst path is the port path from ``ing_sch_job`` into
  ``entry_aborted_q`` (+7.9 ps), which was not changed.
- The ingest's deadline sum no longer appears among its latest paths. Its
  worst register path is the window's index sum into ``u_window.exp_q``
  (+76.2 ps), and the layout estimate's latest path is the round-robin pick
  to the ``ing_regs_form_bank`` port (+10 ps).
- The posterior banks alone read out from the forward registers with
  +1,258.5 ps to the ``pm_vnu_rd_data`` port (3 cells). The forward's effect
  on the restart sweep's write path can be seen only at the top level, where
  that path runs from a bank through the sweep into another bank.
- ``make synth-graph_store`` fails on two port paths that end in the record
  pool and the scoreboard lookup: from the table bus ``regs_all_tbl``
  through the pool's lane select into the record tiles' write data
  (-224.7 ps, 1,189 endpoints, the select nets reaching 30 to 35 gates
  unbuffered), and from ``eng_gs_issue_hold`` through the head's check, the
  scoreboard clear and the lookup select into ``ahead_blocked_q``
  (-203.8 ps, 1 endpoint). Inside the block both ports are driven by
  registers. Its register paths pass (+134.0 ps, the lookup from
  ``rd_ptr_q``). On commit eea3eb1 the same run failed by -263.4 ps at 660
  endpoints, on the same two paths (-114.5 ps on the hold) and on 60
  endpoints from the template port ``regs_gs_tmpl``.
- The pool now registers the table bus (commit 2d9dfe3), and the pool's
  write data then meets the clock from that register (+107.5 ps, 14 cells).
  The hold path is the only failing endpoint left in the graph store alone
  (-158.3 ps, 32 cells). The hold selects, through the scoreboard clear,
  which group the lookup reads in the same cycle, so it cannot be moved off
  that path in the graph store alone without changing when a held group
  issues.
- ``make synth-vnu`` fails on the restart sweep's read-to-write path, from
  the ``pm_vnu_rd_data`` port to the ``vnu_pm_wr_data`` port (-163.7 ps, 23
  cells, 1,272 endpoints), which is the budget of two ports around one cycle
  of logic, and on the leg table's write from ``regs_all_tbl`` into
  ``table_words`` (-101.1 ps, 699 endpoints). Its register paths pass (+342.8 ps).
- ``make synth`` and ``make synth-test`` were not run on the changed
  sources. The machine runs one heavy job at a time, and a full-size run of
  commit 82d23f5 waited 45 minutes behind others and was withdrawn, so the
  full-size slack of the three changed paths is not known. The eea3eb1 run
  above remains the latest full-size figure.

Reads past the end of an array
------------------------------

Synthesis warned that reads could pass the end of an array in the counter
read of the registers, the issue's record FIFO, the leg table, the solution
buffer select and the commit's carry buffer, where an index of n bits names
an array of fewer than 2^n entries. Each of these now selects among the
entries that exist, or, for the record FIFO, reads a copy padded to the
pointer range with empty entries, and the checkers assert that the FIFO
pointers, the carry slot and the solution buffer stay in range. The
elaboration check that ``make elab`` runs (run once, on the default build at
commit c247680) and the unit runs above give no such warning for these
files. The warnings left are in the RAM wrappers (a posterior bank of 160
words and the graph pool of 768 records behind wider addresses) and in a
position-map read of the package.

Macro mapping by access
-----------------------

The arrays were then mapped by their access (see the architecture note, section
Macro mapping): tables that are never read while written moved to single-port
RAMs, deep arrays to the 2,048 x 39 RAM and whole-word arrays to the 256 x 256
RAM. The counts below follow from the tiling of the wrappers at commit 77088d4.

.. list-table::
   :header-rows: 1

   * - Memory
     - Macro
     - Count
   * - prior generator schedule, 32 fill banks x 2 table banks
     - 2,048 x 39 RAM
     - 64
   * - check state
     - 128 x 64 register file
     - 64
   * - graph records
     - 256 x 256 RAM
     - 33
   * - prior generator mechanisms
     - 2,048 x 39 RAM
     - 32
   * - bank address delay
     - 32 x 46 register file
     - 26
   * - solution buffers
     - 128 x 64 register file
     - 20
   * - Benes delay
     - 32 x 46 register file
     - 19
   * - ingest ring, job information and carries
     - 128 x 64 register file
     - 18
   * - commit columns
     - 2,048 x 39 RAM
     - 16
   * - prior halves
     - 256 x 256 RAM
     - 8
   * - commit observables and boundaries
     - 2,048 x 39 RAM
     - 8
   * - scheduler jobs
     - 32 x 46 register file
     - 8

That is 316 macros (120 RAMs of 2,048 x 39, 41 of 256 x 256, 102 register
files of 128 x 64 and 53 of 32 x 46), whose Liberty areas add up to
547,727 square micrometres against the 640,052 that ``make synth`` measured
before. ``make synth`` on the sources at commit 77088d4 measured the same 316
macros and 547,727.1 square micrometres of macro area, in 2,791,057 cells
(616,086 registers) and 945,881 square micrometres in all. Its netlist slack
is -307.5 ps, the layout estimate meets the clock with +10 ps, and 1,797
endpoints fail. None of the failing groups starts or ends at a macro. Most
(1,387, down to -118.0 ps) are paths between the posterior banks' flops, and
the rest are the ingest job sums (-307.5 ps), the sweep's weight sums, the
scheduler's deadline compare and the window index into the carry valid bits,
as before.

Full size on the merged sources
-------------------------------

``make synth`` on commit 2f9eb81, which holds every change above, meets the
clock. No endpoint fails in the netlist timing, and the layout estimate meets
2,222 ps with 31 ps to spare. The run took 3 minutes 52 seconds on four
threads (498 s of processor time) with a peak of 8.4 GB.

We ran it again on commit 38ef5ce, after the convergence, carry lookup, slot
fill, scheduler and graph store changes, alone on the machine with eight
threads (3 minutes 13 seconds, 543 s of processor time, a peak of 8.8 GB).
It meets the clock with +72.7 ps in the netlist timing and 15 ps to spare in
the layout estimate, whose latest path now runs from the record pool's macro
read register to the issue's ``p_edges_q``. The worst register path is the
graph store's sequencer (``round_q`` to ``round_ends_q``, depth 21), the
worst input path +210.0 ps and the worst output path +637.5 ps. The tables
below give the groups of the first run.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Registers
     - Macros
     - Area
     - Macro area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth``
     - 2f9eb81
     - 2,782,988
     - 619,783
     - 316
     - 946,517
     - 547,727
     - +45.7
     - +31
     - 0
   * - ``make synth``
     - 38ef5ce
     - 2,794,748
     - 623,659
     - 316
     - 948,403
     - 547,727
     - +72.7
     - +15
     - 0

Its worst path in each group:

.. list-table::
   :header-rows: 1

   * - Group
     - Start
     - End
     - Slack
     - Depth
   * - register to register
     - ``u_bp_engine.u_vnu.vnu_conv_flip[104]``
     - ``u_bp_engine.u_conv.converged_q``
     - +45.7
     - 44
   * - input to register
     - ``s_axis_syn_tdata[0]``
     - ``u_ingest.u_parse.pkt_mask_q[18]``
     - +278.3
     - 15
   * - register to output
     - ``u_regs.ctx_q[137]``
     - ``s_axis_syn_tready``
     - +696.5
     - 7

- The tightest path is the convergence check, from the VNU's flip flags
  through the flip-free test of a group into ``converged_q``. The paths that
  failed the run on commit 77088d4 (the posterior bank flops, the ingest's job
  sums, the sweep's weight sums, the scheduler's pick and the carry valid
  bits) now pass. The next latest group is the window index into the ring's
  carry valid bits (``u_ingest.u_window.cur_idx_q`` to
  ``u_ingest.u_ring.cbuf_valid_q``, +63.1 ps).
- The layout estimate's latest path is still the scoreboard lookup, from the
  issue's record FIFO read pointer to ``ahead_blocked_q``.
- The macros are the 316 of the mapping by access, with the same area.
- Hold is not timed before layout.

``make synth-test`` on the same commit fails. Its netlist is written before
the timing reports, and it is the netlist that the gate-level run below
simulates.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Registers
     - Macros
     - Area
     - Macro area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth-test``
     - 2f9eb81
     - 1,495,051
     - 295,027
     - 161
     - 533,738
     - 320,246
     - -156.4
     - +19
     - 129

Its failing endpoints fall into three groups:

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Worst slack
     - Endpoints
   * - ``u_sched.rd_ptr_q``
     - ``u_sched.low_first_q``
     - -156.4
     - 5
   * - ``u_ingest.u_window.ahead_q``
     - ``u_ingest.u_ring.cbuf_valid_q``
     - -150.6
     - 123
   * - ``u_bp_engine.u_vnu.vnu_conv_flip``
     - ``u_bp_engine.u_conv.converged_q``
     - -65.8
     - 1

The first is the scheduler's pair compare, 40 cells from the queue pointers
through the head select and a subtractor. It now starts from registered head
entries (commit f512966), which neither ``make synth-test`` nor the
gate-level run below has seen. The second is the window's look-ahead index
into the ring's carry valid bits, and the third is the convergence check. All three pass at full size, where the ingest path keeps
+63.1 ps and the convergence check is the tightest path (+45.7 ps), so they
have little margin in either build.

Scheduler head registers
------------------------

``make synth-test`` failed by -156.4 ps at 129 endpoints (total -14,158 ps)
before this change. Its worst path ran from ``u_sched.rd_ptr_q[7]`` to
``u_sched.low_first_q[2]`` (40 cells), because at four contexts the head
deadline was read through the queue pointer and compared in the same cycle.
Five endpoints were in the scheduler's ``low_first_q``, one in the
convergence check and 123 in the ingest ring's ``cbuf_valid_q``. Each queue
now keeps its oldest entry's deadline and tag in registers (commit f512966),
and the pair compare starts from them.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Registers
     - Area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth-sched``
     - f512966
     - 15,530
     - 3,572
     - 2,845
     - -66.2
     - +222
     - 176
   * - ``make synth-test``
     - bff04e7
     - 1,490,861
     - 295,171
     - 533,308
     - -194.0
     - +8
     - 2,809

Alone, the scheduler's pick compare now has +277.2 ps (``head_deadline_q``
to ``low_first_q``, 32 cells), against +38.5 ps before. The unit fails on the
port path from ``ing_sch_job`` through ``ing_sch_job_ready`` into the queue
entries and the head registers (-66.2 ps, 14 cells), which passed by +7.9 ps
before, because the head registers' enable also took the push. Inside the
block that port is driven by the ingest's registers.

In the test build no endpoint of the scheduler fails any more. The run still
fails, in the prior generator's schedule stage (``u_prior_gen.u_sched``,
``shift_q`` to ``idle_high_q`` and ``idle_low_q``, -194.0 ps at 2,752
endpoints, 37 cells), in the ingest ring's ``cbuf_valid_q`` (55 endpoints),
and at one endpoint each in ``u_prior_gen.slot_bad_q`` and the convergence
check. The first group had no failing endpoint in the run before this
change, which was not made on the same base commit.

Convergence check, carry lookup and slot fill
---------------------------------------------

On the merged sources (commit b6f8f2f) ``make synth-test`` failed by
-104.7 ps at 10 endpoints. One was the convergence check
(``u_bp_engine.u_vnu.vnu_conv_flip`` to ``u_bp_engine.u_conv.converged_q``,
40 cells) and nine were in the ingest ring's ``cbuf_valid_q``, from the
window's ``ahead_q`` (-23.3 ps, 30 cells). The prior generator's schedule
stage had no failing endpoint in this run. We changed four paths:

- Convergence check: the count and the decision waited for the sum of the
  count and the record's good rows, and the decision compared the saturated
  sum with the window's rows once more. The rows still missing are now formed
  from the count and row registers beside the flip count, so the saturation
  and the decision compare the record's good rows with them.
- Carry lookup: ``ahead_q`` selected the window start, which was then
  subtracted from the carry's round and from the rounds arrived before the
  range and arrival compares. The ring now forms the carry's round less one
  and less two when the carry arrives, and the window tests range and
  arrival by equality compares of registers, for both starts and both
  entries, with the selects after them.
- Slot fill: the shift by ``PWL_SHIFT`` is taken at stage 4, so stage 5 holds
  only the sum, the saturation and the sign and magnitude in front of the
  scratch write. The fill keeps its five stages.
- Bad slot reads: the OR over every mechanism is split into one per lane at
  stage 2 and one per word at stage 3. ``slot_bad_q`` is set a cycle later
  than before, and it only marks the job's done.

No unit's cycle behaviour at its ports changes.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Registers
     - Area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth-test``
     - b6f8f2f
     - 1,495,725
     - 295,506
     - 533,828
     - -104.7
     - +17
     - 10
   * - ``make synth-test``
     - 7a9407c
     - 1,494,263
     - 295,298
     - 533,605
     - +13.5
     - +13
     - 0

The test build now meets the clock in the netlist timing and in the layout
estimate. Its five worst paths are all in the graph store's issue sequencer,
the worst from ``u_seq.round_q`` to ``u_seq.record_q`` (+13.5 ps, 22 cells),
so no path of the changed units is among them. The margin is small, and
earlier runs moved unchanged paths by more than that, so a later run can
fail again.

Layout
------

We lay out the block unit by unit with ``make pnr``, because it is far past
40,000 cells. Each unit is synthesized alone as in the runs above, and the
router takes that netlist through the stock flow, from one configuration
(``syn/pnr/config.mk``) and the constraints of synthesis (``syn/lbv.sdc``).
The README of ``tools/`` says which unit is laid out at which size and why.
Timing is signed off at the WC corner (slow libraries) and the BC corner
(fast libraries), and the reset is timed from clock tree synthesis on,
once placement has buffered its net. A unit passes with every net routed, no
fault in the router's DRC report, no negative setup or hold slack at either
corner, and a minimum and a maximum delay on every port.

All units were built from the sources at commit eea3eb1, so later timing
changes to the ingest, the scheduler, the posterior memory and the graph store
are not in them. Each unit ran with its settings of commit 9281fae, but for the
first runs of ``cnp``, ``bp_engine_ctl``, ``sol_store`` and ``ingest``
described below. Slacks are in ps,
area in square micrometres and run time in seconds, on a machine that other
jobs shared, so the run times are only a guide.

.. list-table::
   :header-rows: 1

   * - Target
     - Size
     - Area
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Run time
     - Result
   * - ``make pnr-reset_sync``
     - default
     - 8
     - 1%
     - +1,270.5
     - +26.3
     - +1,356.2
     - +11.4
     - 0
     - 432
     - pass
   * - ``make pnr-regs``
     - default
     - 4,028
     - 55%
     - +110.0
     - +54.8
     - +437.4
     - +14.0
     - 0
     - 633
     - pass
   * - ``make pnr-dma``
     - default
     - 473
     - 58%
     - +329.3
     - +27.7
     - +519.6
     - +13.5
     - 0
     - 165
     - pass
   * - ``make pnr-sched``
     - default
     - 3,668
     - 58%
     - +57.2
     - +56.9
     - +415.2
     - +15.4
     - 0
     - 412
     - pass
   * - ``make pnr-cnp``
     - default
     - 4,170
     - 49%
     - +542.1
     - +53.0
     - +1,013.5
     - +12.4
     - 0
     - 591
     - pass (second run)
   * - ``make pnr-benes``
     - default
     - 6,053
     - 61%
     - +840.9
     - +61.2
     - +1,164.4
     - +15.7
     - 0
     - 1,627
     - pass
   * - ``make pnr-conv``
     - default
     - 63
     - 65%
     - +100.6
     - +12.8
     - +652.9
     - +11.8
     - 0
     - 59
     - pass
   * - ``make pnr-relay``
     - default
     - 41
     - 60%
     - +278.9
     - +11.8
     - +497.9
     - +11.1
     - 0
     - 136
     - pass
   * - ``make pnr-bp_engine_ctl``
     - default
     - 763
     - 36%
     - +434.2
     - +36.2
     - +567.7
     - +15.2
     - 0
     - 414
     - pass (second run)
   * - ``make pnr-hazard_sb``
     - default
     - 23,722
     - 57%
     - +173.0
     - +64.6
     - +635.3
     - +18.9
     - 0
     - 2,670
     - pass
   * - ``make pnr-ingest``
     - default
     - none
     - none
     - none
     - none
     - none
     - none
     - 2,449 and 2,360
     - 1,206 and 508
     - miss: router faults after two runs
   * - ``make pnr-sol_store``
     - default
     - none
     - none
     - none
     - none
     - none
     - none
     - 1,042 and 1,478
     - 625 and 617
     - miss: router faults after two runs

What the runs show:

- Every unit that finished, but the solution buffers, meets the clock at
  both corners with no router fault. Timing repair in the flow closed the
  paths that the netlist timing of synthesis showed short before layout
  (``sched`` -90 ps, ``regs`` -141 ps), whose figures have ideal wires and
  leave wide nets unbuffered.
- The hazard scoreboard, at 124,605 cells the largest unit laid out at its
  default size, meets the clock with 173 ps to spare at WC after routing
  187,843 nets.
- The engine control has 2,031 ports for about 3,000 cells. At 45%
  utilization the die edge held only 1,544 pin positions and the flow
  stopped at pin placement, so it is laid out at 25%.
- Hold is met everywhere with 11 to 19 ps at the BC corner, where the flow
  aims at its 10 ps margin (``HOLD_SLACK_MARGIN``).
- The register files have about 200 pins on one 34 um edge, on M4. In the
  first ``cnp`` run, with 2 um halos, two macros stood 4 um apart, pin edge
  against pin edge, and the router left 589 faults there (289 metal spacing,
  145 shorts, 135 end-of-line keep-outs). With 10 um halos the second run is
  clean.
- ``sol_store`` is 20 register files and little logic. At 45% utilization
  with 10 um halos the macros did not fit (the macro placer warned that their
  halos reach over the core edge), and the router left 1,042 faults. At 20%
  with 6 um halos it left 1,478, again at the pin edges of the register files
  (M4 and the vias above it). The flow stopped at its final report, because
  extraction refuses a layout with shorts, so these runs have no timing. The
  section on the macro pin edges below has the cause and the later runs.
- The first ``ingest`` run, at 45% with 10 um halos, left 2,449 router faults
  at the pin edges of the ring's register files (2,113 on M4). The second,
  at 30%, left 2,360 at the same edges (2,138 on M4), so neither a wider halo
  nor a lower utilization gives these pins room. The check-node processor,
  with 8 of the same register files, routed clean. The cause is in the
  section on the macro pin edges below.
- The layout of ``commit`` had not finished when these figures were taken.
  It had reached detailed routing, and after the repair at clock tree
  synthesis its worst setup slack at WC was -176.4 ps, with 1,318 failing
  endpoints, the worst at the output ``cmt_ing_carry_valid``.

Large units
~~~~~~~~~~~

The posterior memory, the VNU, the graph store and the prior generator were
taken up later, from the sources at commit 2f9eb81. The posterior memory ran
with the constraints of that commit, and the VNU with those of commit
7163631, which time the table bus and the issue hold from a register, and
with the pin settings of commit cf9f71e. The graph store and the prior
generator are laid out through their sub-units, as the README of ``tools/``
describes. Cells are those of the unit's netlist before layout.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Area
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Run time
     - Result
   * - ``make pnr-post_mem``
     - 146,163
     - 28,017
     - 60%
     - +103.7
     - +60.9
     - +840.9
     - +16.9
     - 0
     - 235
     - pass
   * - ``make pnr-vnu``
     - 140,715
     - 29,822
     - 64%
     - -20.7
     - +46.6
     - +372.0
     - +10.8
     - 0
     - 314
     - miss: WC setup at 3 endpoints

The graph store's sub-units and the prior generator's lane were not laid out
in this round, and the schedule path was not laid out at all. Their netlists
from ``make pnr-syn-<unit>`` (commit 2f9eb81, with the constraints of that
commit) give the figures below, before the table bus and the issue hold were
timed from a register. The layouts that followed are under Sub-unit layouts
below.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Registers
     - Area
     - Netlist slack
     - Layout estimate
   * - ``make pnr-syn-graph_store_pool``
     - 27,478
     - 5,714
     - 34,402
     - -525.5
     - +6
   * - ``make pnr-syn-graph_store_load``
     - 36,510
     - 11,638
     - 5,448
     - -7.9
     - +191
   * - ``make pnr-syn-graph_store_seq``
     - 6,391
     - 413
     - 744
     - -29.1
     - +9
   * - ``make pnr-syn-graph_store_issue``
     - 181,534
     - 22,827
     - 24,490
     - -159.1
     - +29
   * - ``make pnr-syn-prior_gen_sched``
     - 342,718
     - 25,395
     - 223,612
     - -295.0
     - -141
   * - ``make pnr-syn-prior_gen_lane``
     - 470
     - 61
     - 61
     - +47.8
     - +85

What the runs show:

- Every net of both units is routed, with no router fault and no slew,
  capacitance or fan-out violation.
- The first run of ``vnu`` stopped at pin placement, because its 15,839 ports
  did not fit on every second track of M4 and M5 around a die of 881 um. The
  second run places them on every track of M4 to M7.
- The VNU misses at WC at 3 endpoints (-45.0 ps in all). The worst is the
  path from the input ``cnp_vnu_valid`` into ``vnu_wnb_lane``, which carries
  some 1,000 ps of hold buffers. A port's minimum input delay of 40 ps is
  taken from the ideal clock edge, while the clock reaches the unit's
  registers about 250 ps later at WC through the unit's own tree, so the hold
  repair pads the paths from the inputs. It inserted some 70,000 hold
  buffers in the VNU and 62,000 in the posterior memory, and found 12,970
  endpoints short of hold after clock tree synthesis in the VNU (worst
  -264.9 ps). Inside the engine
  ``cnp_vnu_valid`` comes from the pipeline register ``pipe_valid`` under the
  same clock tree, so the miss is one of the unit alone. Its register paths
  pass with +424.6 ps.
- The graph store's sub-units meet the clock in the layout estimate, whose
  latest paths are the pool's table bus register into the write data of the
  record tiles, the template port into the loader's ``rec_end_q``, the
  sequencer's ``leg_rec_end`` port into ``round_ends_q``, and in the issue the
  buffer flag ``buf_q`` into the same register. The netlist timing leaves
  wide nets unbuffered, and its failing paths were not listed by these runs.
- The schedule path misses in the layout estimate on its slot reads, from
  ``rd_half`` to ``rd_transport_sign``. Inside the prior generator they run
  from a stage register and the mechanism RAM's read data to the lane
  registers, and alone they get two port budgets around that one cycle.

With ``rd_half`` timed from a register (see Constraints) and the slot fill
changed as above, ``make pnr-syn-prior_gen_sched`` at commit 3024546 has
336,242 cells, 25,139 registers and an area of 222,358. It meets the clock
in the layout estimate with +18 ps, whose latest path now runs from the port
``rd_slot`` to ``rd_transport_mag``, and misses by -176.7 ps in the netlist
timing (total -14,386 ps). That run writes no path report, so the failing
netlist paths were not listed. Inside the prior generator ``rd_slot`` is the
mechanism RAM's read data after the row select, not a register, and keeps a
third of the period.

Macro pin edges
~~~~~~~~~~~~~~~

Every RAM and register file of the platform has its signal pins on its left
edge, on M4, each 24 nm square, and its own M4 supply straps start 24 nm
inside that edge. The register files have 212 such pins, three M4 tracks
apart. The DRC reports of the ``sol_store`` runs below show what goes wrong
there. The router reaches a pin with a V4 via dropped onto the pin or just
inside it, and the via's M4 end comes within 13 to 36 nm of the macro's
supply strap, or within 65 nm of the macro's M4 obstruction, where wide metal
needs 72 nm. A pin reached on M4 from outside, with the wire ending where the
pin ends, leaves no fault.

The macros of ``sol_store``, ``ingest`` and ``commit`` are therefore placed by
our own script (``syn/pnr/macro_place.tcl``) and not by the macro placer:

- Macros stand in pairs of columns whose pin edges face a 20 um channel, with
  the back edges of neighbouring pairs 1 um apart, and the arrangement is
  centred in the core at least 10 um from its edge.
- Each macro is moved by less than a track, so that its pins lie on the M4
  tracks and half-way between two M5 tracks.
- M5 is blocked over the outer 0.1 um of every pin edge, so no via can land
  on a pin.
- Rows and the power grid keep 4 um off the sides of the macros
  (``MACRO_ROWS_HALO_X``).

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Placement
     - DRC
     - Result
   * - ``make pnr-sol_store``
     - 2bae621
     - pairs at 18%, pins on the M4 and M5 tracks
     - 7,773
     - miss
   * - ``make pnr-sol_store``
     - 7163631
     - pins between the M5 tracks, access vias on M4 asked to stay inside the
       pins (``VIA_IN_PIN_MIN_LAYER`` and ``VIA_IN_PIN_MAX_LAYER``)
     - 394
     - miss
   * - ``make pnr-ingest``
     - c6b6057
     - pairs at 30%, pins between the M5 tracks, M5 blocked over the pin edges
     - 0
     - pass

What the runs show:

- In the first run every pin centre lay on an M5 track, and the router
  dropped a via into nearly every pin: 6,987 of the 7,773 faults were on M4
  at the pin edges, 4,730 of them against the macros' supply pins and 2,250
  against their obstructions. That is more than either earlier run with the
  macro placer.
- In the second run 246 faults were still on M4 at the pin edges, from vias
  placed at the pins' edge or centre. The router keeps such vias inside the
  pins only where it can, and it warned that 2,170 vias stood out of their
  pins. Another 21 were on M1 to M3 between back-to-back macros that
  stood 8 nm apart, which the 1 um gap now avoids. Extraction refused the
  layout (63 shorts), so the run has no timing.
- With M5 blocked over the pin edges, ``ingest`` routed clean (23 faults after
  the first iteration, none after the second) and meets the clock at both
  corners, with the 18 register files in three rows of three pairs.
- ``sol_store`` had two runs in this round without the M5 blockage, and a
  third with it, which passes (table below).
- ``commit``, whose outputs now come from registers, uses the same script at
  30% (commit c6b6057). No routed ``ingest`` netlist has been through
  ``make eqcheck-pnr-ingest``. The routed ``sol_store`` netlist of commit
  840513b is proved equal to its RTL by ``make eqcheck-pnr-sol_store``.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Area
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Run time
     - Result
   * - ``make pnr-ingest``
     - c6b6057
     - 12,400
     - 34%
     - +77.3
     - +55.2
     - +431.3
     - +13.4
     - 0
     - 117
     - pass
   * - ``make pnr-sol_store``
     - 840513b
     - 6,579
     - 20%
     - +333.8
     - +34.3
     - +902.8
     - +31.6
     - 0
     - 76
     - pass
   * - ``make pnr-commit``
     - 840513b
     - 86,227
     - 31%
     - -1.3
     - -50.0
     - +418.9
     - -30.4
     - 0
     - 147
     - miss

With the M5 blockage, ``sol_store`` routes clean and meets both corners. The
commit unit, whose outputs now come from registers, routes with no fault and
comes within 1.3 ps of the clock at WC, against -176.4 ps before. It misses
on hold at both corners. The section on input minimums below gives the cause
and a run that passes. Both runs
were made on the machine alone, after the other work of the day.

Unit runs with the in-block port budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the table bus and the issue hold given a register's clock-to-output
(see Constraints), the two units that failed alone on those ports were run
again on commit 840513b.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth-vnu``
     - 920,326
     - +117.6
     - +21
     - 0
   * - ``make synth-graph_store``
     - 337,675
     - -126.5
     - +21
     - 47

The VNU now meets the clock alone. The graph store fails on another input,
``sch_eng_load_job`` into the loader's ``tail_q`` (-126.5 ps, 25 cells), and
on the scoreboard lookup from ``rd_ptr_next_q`` to ``ahead_blocked_q``
(-34.7 ps, 36 cells), which passes inside the full-size run of ``make synth``.

Scheduler and graph store alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler's head registers were first changed to load without the push
on their enable (commit f9e019b). On that change ``make synth-sched`` still
failed by -65.0 ps at 111 endpoints, all from ``ing_sch_job`` through
``ing_sch_job_ready`` into the queue entries (``entry_deadline_q``,
``entry_tag_q`` and ``entry_aborted_q``). Each queue now forms its push from
its own full flag and the offered context, which is the same signal without
the ready's select by context (commit 4ffa342).

In the graph store the scoreboard lookup read its group from the record FIFO
through the read pointers, and the FIFO select and the fan-out of the word
address took some 860 ps of the failing path. The head and the two entries
after it are now also kept in registers, with the bank addresses and the
group-last and error flags that the lookup and the group checks read (commit
9ed5c81). The checker asserts that each copy equals its FIFO entry wherever
the FIFO holds one. The loader used to size a load from the
``sch_eng_load_job`` port through a multiply in the cycle of the accept. It
now registers the job and sizes the load in the next cycle, so its first ring
read comes one cycle later (commit 02050e4). The template directory port
``regs_gs_tmpl`` gets a register's clock-to-output (see Constraints). The
job port does not, because the scheduler drives it from its job RAM through
the wrapper's hold select, and the scheduler alone delivers it 685 ps after
the clock, close to the default budget.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - ``make synth-sched``
     - f9e019b
     - 15,524
     - -65.0
     - +145
     - 111
   * - ``make synth-sched``
     - 9ed5c81
     - 15,534
     - +176.8
     - +185
     - 0
   * - ``make synth-graph_store``
     - 9ed5c81
     - 347,334
     - -51.3
     - +6
     - 59
   * - ``make synth-graph_store``
     - cfdba45
     - 346,093
     - +50.7
     - +6
     - 0
   * - ``make synth-sched``
     - cfdba45
     - 15,533
     - +161.6
     - +187
     - 0

What the runs show:

- Both units meet the clock alone at commit cfdba45. The scheduler's worst
  path is now from ``pick_ctx_q`` to ``head_tag_q`` (+161.6 ps, 17 cells),
  and its input paths keep +176.6 ps into ``ing_sch_job_ready``.
- With the copies the lookup passes, and the latest path of the graph store's
  layout estimate moved from the copies to the sequencer (``u_issue.buf_q``
  to ``u_seq.round_ends_q``). Its worst netlist path runs from the pool's
  table bus register ``tbl_q`` to ``u_seq.active_q`` (+50.7 ps, 22 cells).
- The run at commit 9ed5c81 failed on the template directory port into the
  loader's ``rec_end_q`` (58 endpoints) and ``record_over_q`` (-51.3 ps,
  20 cells), which had passed at commit 840513b. The job port into
  ``tail_q``, which had failed there by -126.5 ps, passed in that run with
  the loader unchanged, so the port paths of this unit move by more than
  100 ps between runs of changed sources.
- The graph store alone keeps 6 ps in its layout estimate, so its margin
  stays small.

Sub-unit layouts
~~~~~~~~~~~~~~~~

The graph store's sub-units and the prior generator's lane were laid out
later, on commit b6f8f2f, whose sources and constraints are those of commit
840513b. Cells are those of the unit's netlist before layout.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Area
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Run time
     - Result
   * - ``make pnr-graph_store_pool``
     - 27,482
     - 36,448
     - 47%
     - +121.8
     - +72.7
     - +405.1
     - +14.4
     - 0
     - 198
     - pass
   * - ``make pnr-graph_store_load``
     - 36,510
     - 7,087
     - 39%
     - +240.6
     - +69.3
     - +596.6
     - +21.4
     - 0
     - 96
     - pass
   * - ``make pnr-graph_store_issue``
     - 181,717
     - 32,135
     - 59%
     - +35.8
     - +56.2
     - +418.5
     - +14.6
     - 0
     - 316
     - pass
   * - ``make pnr-prior_gen_lane``
     - 470
     - 70
     - 54%
     - +266.4
     - +15.5
     - +863.0
     - +11.5
     - 0
     - 39
     - pass

What the runs show:

- The pool's 11 RAM macros (``fakeram7_256x256``) are placed by the macro
  placer with 10 um halos, and the router leaves no fault at their pin edges.
  The netlist timing of synthesis showed -557.5 ps for the pool, with ideal
  wires and wide nets unbuffered, and its layout estimate +11 ps. The layout
  meets the clock.
- The loader's 13,523 ports fit on M4 to M7 around its die at 30%
  utilization, and the issue's 19,883 ports around its die at 45%.
- The issue, with the sequencer and the scoreboard at 24 words, routes
  286,874 nets with no fault. Before layout its netlist timing showed
  -188.0 ps and its layout estimate +27 ps. The latest path at WC after
  routing runs from the input ``load_issue_rec_base`` into the sequencer's
  ``round_ends_q`` (+35.8 ps), and the latest register path into the same
  register from ``buf_q`` (+131.3 ps).
- The hold repair inserted 5,044 hold buffers in the pool, 3,638 in the
  loader and 39,296 in the issue.
- ``make eqcheck-pnr-graph_store_pool``, ``make eqcheck-pnr-graph_store_load``
  and ``make eqcheck-pnr-prior_gen_lane`` prove those routed netlists equal
  to their RTL (table below). ``make eqcheck-pnr-graph_store_issue`` was not
  run in the machine time we had.

Input minimums at the unit's clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hold misses of ``commit`` and the setup miss of ``vnu`` had one cause. A
minimum input delay counted from the ideal clock edge, while the unit's own
tree brings the clock to its registers 150 to 650 ps later, so the hold repair
padded every path from an input by about the depth of the tree. In the
``commit`` run of commit 840513b it put in 15,269 hold buffers and stopped at
its limit on buffers with 31 endpoints still short of hold, every one of them
on a path from an input. The padding on the path from ``rst_n`` into
``u_walk.pos_map_q`` cost the last 1.3 ps of setup. No path between
registers missed hold.

Inside the block each input of a unit comes from a register under the same
tree. A unit alone therefore takes its input minimums against the virtual
clock ``clk_neighbour`` (see Constraints), and from the floorplan on the
router gives that clock the arrival of the clock at the unit's own registers.
The clock has one latency for both corners, and hold takes the earliest
arrival at either corner, so at WC a neighbour's register may be taken to see
the clock earlier than any register of the unit does. Outputs keep their
minimum of 10 ps against the clock edge, because the latest arrival at WC
would fail every output at BC. The hold of such a path is checked at the input
of the unit that reads it.

The change affects every unit laid out or synthesized alone, and not
``lbv_top``. It moves only the hold checks at inputs, and the netlist of
synthesis does not change (``make pnr-syn-commit`` gives 15,073 cells and
-75.9 ps of netlist slack before and after). The units that passed before were
not laid out again with it. The first run below left the virtual clock at zero
latency, because the stock flow does not pass the router's own setting for it
on, so its figures are those of commit 840513b. The layout's hook now sets it.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Area
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Hold buffers
     - Run time
     - Result
   * - ``make pnr-commit``
     - 02370be
     - 86,227
     - 31%
     - -1.3
     - -50.0
     - +418.9
     - -30.4
     - 0
     - 15,269
     - 131
     - miss, clock at zero latency
   * - ``make pnr-commit``
     - ed04f8e
     - 85,035
     - 31%
     - +371.6
     - +43.6
     - +543.2
     - +12.7
     - 0
     - 2,809
     - 88
     - pass
   * - ``make pnr-vnu``
     - ed04f8e
     - 24,561
     - 53%
     - +209.9
     - +28.3
     - +467.7
     - +10.9
     - 0
     - 18,005
     - 213
     - pass
   * - ``make pnr-ingest``
     - ed04f8e
     - 11,575
     - 32%
     - +195.2
     - +23.9
     - +466.0
     - +13.3
     - 0
     - 1,099
     - 102
     - pass

What the runs show:

- In ``commit`` the virtual clock took 231 ps (earliest, at BC) to 416 ps
  (latest, at WC) at the end, and the hold repair put in 2,809 buffers. The
  routed design has 24,099 signal nets, against 36,815 before.
- In ``vnu`` (8 words, 140,715 cells before layout, sources of commit
  ed04f8e) it took 155 ps to 284 ps, and the hold repair put in 18,005
  buffers, against some 70,000 in the run of commit 2f9eb81. The input
  ``cnp_vnu_valid`` no longer limits setup.
- ``ingest`` was laid out again on the same commit, so that its routed
  netlist can be proved. Its sources have not changed since commit c6b6057.
- All three units meet the clock at both corners with every net routed and
  no router fault.


Layouts of the merged sources
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units whose sources changed after their last layout were laid out again
on commit 38ef5ce, with the input minimums at the unit's clock tree, one at a
time on a machine with nothing else running, and each routed netlist was
proved equal to its RTL with ``make eqcheck-pnr-<unit>``. The RTL of commit
38ef5ce is that of the final sources of this round of work.

.. list-table::
   :header-rows: 1

   * - Target
     - Area
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Run time
     - Proof
   * - ``make pnr-sched``
     - 3,400
     - 51%
     - +347.9
     - +25.4
     - +533.0
     - +13.1
     - 0
     - 57
     - proved in 10 s
   * - ``make pnr-ingest``
     - 12,007
     - 32%
     - +259.8
     - +27.5
     - +504.6
     - +13.4
     - 0
     - 95
     - proved in 17 s
   * - ``make pnr-graph_store_load``
     - 6,710
     - 37%
     - +546.2
     - +20.7
     - +625.9
     - +21.4
     - 0
     - 87
     - proved in 11 s
   * - ``make pnr-conv``
     - 64
     - 63%
     - +87.4
     - +26.8
     - +652.7
     - +28.3
     - 0
     - 38
     - proved in 1 s
   * - ``make pnr-graph_store_issue``
     - 30,102
     - 53%
     - +339.1
     - +31.0
     - +543.3
     - +14.7
     - 0
     - 259
     - proved in 151 s
   * - ``make pnr-regs``
     - 3,800
     - 52%
     - +334.8
     - +31.8
     - +541.0
     - +15.1
     - 0
     - 64
     - proved in 11 s
   * - ``make pnr-bp_engine_ctl``
     - 674
     - 32%
     - +429.1
     - +16.4
     - +566.4
     - +21.1
     - 0
     - 44
     - proved in 3 s

Every run passes. The prior generator's schedule path (``make
pnr-prior_gen_sched``) was started on the same commit and stopped in global
placement after about five minutes, to leave the machine to the CI run, so it
has no layout.

Equivalence
~~~~~~~~~~~

``make eqcheck`` proves each routed netlist (the flow's ``6_final.v``) equal
to the RTL of its unit at the same sizes, and each netlist of ``make
synth-<unit>``. Where the reference holds unknown values (an index past the
end of an array, for example), the proof takes them as free to choose, and
the table says so.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Proof time
     - Result
   * - ``make eqcheck-pnr-reset_sync``
     - routed
     - 12 s
     - proved
   * - ``make eqcheck-pnr-regs``
     - routed
     - 170 s
     - proved, unknowns free
   * - ``make eqcheck-pnr-dma``
     - routed
     - 33 s
     - proved
   * - ``make eqcheck-pnr-sched``
     - routed
     - 116 s
     - proved, unknowns free
   * - ``make eqcheck-pnr-cnp``
     - routed
     - 56 s
     - proved
   * - ``make eqcheck-pnr-benes``
     - routed
     - 91 s
     - proved
   * - ``make eqcheck-pnr-conv``
     - routed
     - 17 s
     - proved
   * - ``make eqcheck-pnr-relay``
     - routed
     - 13 s
     - proved
   * - ``make eqcheck-pnr-bp_engine_ctl``
     - routed
     - 27 s
     - proved
   * - ``make eqcheck-pnr-hazard_sb``
     - routed
     - 156 s
     - proved, unknowns free
   * - ``make eqcheck-synth-cnp``
     - synthesized
     - 37 s
     - proved
   * - ``make eqcheck-synth-benes``
     - synthesized
     - 43 s
     - proved
   * - ``make eqcheck-synth-hazard_sb``
     - synthesized
     - 344 s
     - proved, unknowns free
   * - ``make eqcheck-synth-dma``
     - synthesized
     - 11 s
     - proved
   * - ``make eqcheck-pnr-post_mem``
     - routed
     - 37 s
     - proved, unknowns free
   * - ``make eqcheck-synth-post_mem``
     - synthesized
     - 249 s
     - proved, unknowns free
   * - ``make eqcheck-pnr-graph_store_pool``
     - routed
     - 10 s
     - proved
   * - ``make eqcheck-pnr-graph_store_load``
     - routed
     - 11 s
     - proved, unknowns free
   * - ``make eqcheck-pnr-prior_gen_lane``
     - routed
     - 1 s
     - proved
   * - ``make eqcheck-pnr-commit``
     - routed
     - 8 s
     - proved, unknowns free
   * - ``make eqcheck-pnr-vnu``
     - routed
     - 66 s
     - proved

The proofs of the large units are for the sources at commit 2f9eb81, and
those of the graph store's pool and loader and the prior generator's lane for
commit b6f8f2f. The full-size netlist of ``make synth-post_mem`` has 850,082
cells. The routed ``commit`` and ``vnu`` netlists are those of commit ed04f8e
in the section on input minimums above. The routed ``ingest`` and graph
store issue netlists were proved later on commit 38ef5ce (see Layouts of the
merged sources), and the release runs below add the proofs of ``make
synth-vnu``, ``make synth-ingest`` and the schedule path of the prior
generator.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gatesim`` runs one top-level test on the whole netlist of ``make
synth-test``. The testbench is built with ``TB_NETLIST``, which gives the
netlist no size parameters and leaves out the two hooks that reach inside
the RTL: the relay leg gap, which watches the engine's issue, and the parity
flips, which force the table bus. In that build a parity test stops at its
first flip, and a relay test with ``+perf`` fails, so neither can pass
without its check.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Test
     - Netlist
     - Run time
     - Result
   * - ``make gatesim``
     - 2f9eb81
     - ``top_registers``
     - ``make synth-test``, 1,495,051 cells and 161 macros
     - 378 s with its build
     - pass

``top_registers`` walks the registers four times, resets the block again,
writes the 4,536 table words of ``hp_small`` and decodes its 8 windows, whose
results are compared with the reference model (5 converged), in 31,734
cycles. Every register of the netlist starts unknown. In the first cycle out
of reset the control outputs read ``1011010000`` (from ``s_axis_syn_tready``
to ``irq``), and no assertion of ``tb_xcheck`` failed, so every handshake
output and ``irq`` stayed known after reset and every AXI channel field was
known while its valid was high.

The run has no delays, so it checks the logic that synthesis built and not
its timing. The netlist is the one of the failing ``make synth-test`` run
above, which synthesis writes before its timing reports.

Before the whole netlist could be built, ``make gatesim-units
GATE_TEST=top_smoke`` ran the test build with the eight units that drive the
block's control outputs taken from their netlists at the test-build sizes: the reset synchronizer, the registers, the
DMA, the ingest, the scheduler, the commit, the convergence check and the
relay. Every register of these netlists starts unknown. The test passed in
179 s, and ``tb_xcheck`` found every handshake output and ``irq`` known from
the first cycle out of reset (``1011010000``, from ``s_axis_syn_tready`` to
``irq``) and every AXI channel field known while its valid was high. The rest
of the block ran as RTL. ``make gatesim-units GATE_TEST=top_reset``, which
resets the block again in the middle of its traffic, passed the same way in
469 s.

Release sign-off
~~~~~~~~~~~~~~~~

The release sources differ from those of commit 38ef5ce in the ingest only:
a window's deadline is stamped at the ``tlast`` beat of its last round
(commit 4fca166), and the ring's used counts form their sums beside the
commit select (commit 0e477c0). The constraints of the prior generator's
schedule path alone changed as well (see Constraints). We ran each step below
alone on the machine, with no simulation beside it.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Netlist slack
     - Layout estimate
     - Failing endpoints
     - Peak memory
   * - ``make synth-vnu``
     - c68f9f5
     - 920,326
     - +117.6
     - +21
     - 0
     - 2.8 GB
   * - ``make synth-graph_store``
     - c68f9f5
     - 346,093
     - +50.7
     - +6
     - 0
     - 1.5 GB
   * - ``make synth-ingest``
     - 51cc45e
     - 41,087
     - +177.7
     - +36
     - 0
     - 0.3 GB
   * - ``make synth-test``
     - 51cc45e
     - 1,486,201
     - -29.9
     - +14
     - 1
     - 5.0 GB
   * - ``make synth-sched``
     - 0e477c0
     - 15,517
     - +150.9
     - +154
     - 0
     - 0.1 GB
   * - ``make synth-ingest``
     - 0e477c0
     - 42,037
     - +38.0
     - +2
     - 0
     - 0.3 GB
   * - ``make synth-test``
     - 0e477c0
     - 1,485,962
     - +43.8
     - +4
     - 0
     - 4.8 GB
   * - ``make synth``
     - 0e477c0
     - 2,794,481
     - +131.0
     - +26
     - 0
     - 8.7 GB

The test build of commit 51cc45e failed at one endpoint, from the head of the
ingest's event queue through the ring's commit select and the used count's
add and subtract into ``u_ingest.u_ring.used_q``, 32 cells deep. The deadline
change did not touch that logic, but widened the event entry that the path
starts from. Commit 0e477c0 forms the three possible sums beside the select,
which then only picks one. The full-size block of commit 0e477c0 has
623,851 registers, 316 macros and 948,388 square micrometres (547,727 of
macros), and ran in 3 minutes 43 seconds. Its worst path moved to the graph store's issue
sequencer (``p_det_addr_q`` to ``fifo_q``), with +43.8 ps, and the layout
estimate keeps only 4 ps. ``make synth-ingest`` at full size keeps 2 ps in
its estimate, with its latest path in the window unit, which neither change
touched, so the margins still move by tens of picoseconds between runs.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Area
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Run time
     - Result
   * - ``make pnr-prior_gen_sched``
     - c68f9f5
     - 240,092
     - 48%
     - -296.8
     - +46.2
     - +367.0
     - +11.2
     - 0
     - 1,337
     - miss
   * - ``make pnr-prior_gen_sched``
     - cda908e
     - 243,834
     - 49%
     - -158.5
     - +31.8
     - +499.8
     - +13.0
     - 0
     - 1,403
     - miss
   * - ``make pnr-ingest``
     - 51cc45e
     - 12,021
     - 32%
     - +196.1
     - +21.8
     - +487.8
     - +13.6
     - 0
     - 152
     - pass
   * - ``make pnr-ingest``
     - 0e477c0
     - 12,008
     - 32%
     - +330.9
     - +31.5
     - +511.8
     - +4.1
     - 0
     - 93
     - pass

The schedule path of the prior generator was laid out for the first time.
Its synthesis of commit c68f9f5 (334,680 cells) missed by -339.7 ps in the
netlist timing and met the layout estimate by 2 ps, and the layout missed WC
setup by -296.8 ps on a path from ``rd_slot`` through the slot scratch
select to ``rd_idle_mag``, which the unit's port budgets took 983 ps of.
That run already took ``rd_slot`` at the mechanism RAM's clock to output.
Inside the prior generator the slot values pass only the kind select before
the stage 2 registers, so the second attempt also gave those outputs the
budget of their receivers. Its synthesis then met with +1.9 ps and +6 ps in the
estimate, but the layout still missed by -158.5 ps, on the same kind of path
to ``rd_transport_mag``. Of its 1,870 ps about 600 ps are buffers on wires
between pins that the floorplan puts on different edges of the die. Both
runs routed every net with no router fault. The detailed route needed
17.1 GB, the most of any run here. Registering the slot values inside the
unit would add a stage to the prior generator's pipeline, so we list the
miss rather than change the architecture at this point.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Proof time
     - Result
   * - ``make eqcheck-synth-vnu``
     - c68f9f5
     - 856 s
     - proved
   * - ``make eqcheck-pnr-prior_gen_sched``
     - cda908e
     - 332 s
     - proved, unknowns free
   * - ``make eqcheck-synth-ingest``
     - 51cc45e
     - 18 s
     - proved
   * - ``make eqcheck-pnr-ingest``
     - 51cc45e
     - 20 s
     - proved
   * - ``make eqcheck-synth-ingest``
     - 0e477c0
     - 18 s
     - proved
   * - ``make eqcheck-pnr-ingest``
     - 0e477c0
     - 18 s
     - proved
   * - ``make eqcheck-synth-sched``
     - 0e477c0
     - 4 s
     - proved

``make eqcheck-synth-graph_store`` on the netlist of commit c68f9f5 (whose
graph store is that of the release) was stopped undecided after 12 minutes
of its hour, to leave the machine to the CI run, and again after 16 minutes
at the end of our machine time, so that netlist is not proved. The proof of the prior generator's
schedule path is of the routed netlist of the second attempt, whose layout
misses the clock.

``make gatesim`` passed ``top_registers`` on the whole ``make synth-test``
netlist of commit 51cc45e (340 s with its build), with the control outputs
``1011010000`` in the first cycle out of reset and no assertion of
``tb_xcheck`` failing. It passed the same way on the netlist of commit
0e477c0, which meets the clock (235 s with its build): the 8 windows of
``hp_small`` matched the reference model (5 converged).
