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

The RAM wrappers are still behavioural arrays. An array of up to 4,096 bits is
built from flip-flops, as it will be in the shipped netlist (a posterior bank
holds 1,760 bits and a memory-value bank 1,600). A larger array will be a macro
and is cut to one word for now. Its address decode is therefore neither built
nor timed, and its read data leaves a flip-flop, which is faster than a macro
output. Cells and area leave out every macro.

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
       ``lbv_vnu``, ``lbv_graph_store``, ``lbv_dma``, each alone
     - default parameters

A run fails when the netlist timing or the layout estimate of synthesis shows
negative setup slack. The netlist timing uses an ideal clock and leaves wide
nets unbuffered. The layout estimate adds wires, the clock tree and buffers.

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

DMA
---

``make synth-dma`` was run on the sources at commit 1fc71b2. The DMA meets the
clock alone, with the usual port budgets.

.. list-table::
   :header-rows: 1

   * - Cells
     - Registers
     - Area
     - Netlist slack
     - Layout estimate
     - Failing endpoints
   * - 15,993
     - 4,488
     - 2,383
     - +110
     - +21
     - 0

The beat buffer is 4,096 of the registers. The worst path runs from
``m_axi_rvalid`` through the error check and the burst issue into
``credits_q`` (17 cells), and the worst register path is the address increment
(``next_addr_q``, +628 ps, 32 cells). Synthesis reported that the clock leaves
this unit much room and spent the spare time on area, which is why the layout
estimate is close to zero.
