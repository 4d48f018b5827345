Synthesis
=========

We synthesize the block at the slow corner of the ASAP7 platform (RVT cells,
SS libraries) and time the netlist against a 450 MHz clock (2,222 ps). The
constraints are in ``syn/lbv.sdc``, and the command lines are in ``tools/``,
whose README tells where each run writes its netlist and reports. Registers
keep the polarity of their RTL signals, so that the netlist can later be
proved equivalent register by register. Place and route was not run.

Constraints
-----------

- One clock ``clk`` of 2,222 ps, with 60 ps of setup and 20 ps of hold
  uncertainty until the clock tree exists.
- Every data port has a maximum delay of a third of the period (733 ps) outside
  the block, and a minimum of 40 ps at inputs and 10 ps at outputs. Inputs are
  driven by a BUFx2 cell and outputs drive 2 fF.
- ``rst_n`` gets the same delays but is a false path, and so are the
  asynchronous clear pins, because the reset net is not buffered before
  placement. Paths from the synchronized reset into data logic (the port
  handshakes) are timed.

A unit synthesized alone takes the same port budgets. That is pessimistic for a
port that another unit drives straight from a register, so we also give each
unit's worst register-to-register path.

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
       ``lbv_vnu``, ``lbv_graph_store``, each alone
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
