# CLOCK (times in ps and loads in fF, as in the cell libraries)
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Margin for jitter and skew until the clock tree is built
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORTS OF A UNIT ALONE
# Inside the block each port of a unit, but those of the block itself
# (below), is launched or captured by a register under the same tree, which
# a unit alone sees through the virtual clock clk_neighbour. Layout gives it
# the latest arrival of the clock at the unit's registers at WC as its late
# latency and the earliest at BC as its early one, and the two serve both
# corners (see Tools, section Layout).
# Against the ideal edge an input gained the whole insertion delay of the
# tree. The virtual clock has no latency until the tree exists, so synthesis
# sees the ideal edge.
if {[current_design] eq "lbv_top"} {
  set port_clock clk
} else {
  create_clock -name clk_neighbour -period $clock_period
  set_clock_uncertainty -setup 60 [get_clocks clk_neighbour]
  set_clock_uncertainty -hold 20 [get_clocks clk_neighbour]
  set port_clock clk_neighbour
}

# In layout a unit's outputs are captured at the clock pin of one of its
# registers, which gives the tree's arrival at each corner. The virtual clock
# would capture them at its BC latency, and fail a register's output with a
# pair budget at WC by the difference between the corners. The pin lies
# within the tree's skew of the capturing register's arrival, and never after
# the reader's late latency. Synthesis estimates the tree for outputs on the
# virtual clock but not at a pin, so it keeps the virtual clock. The layout
# settings set LBV_LAYOUT.
if {[info exists ::env(LBV_LAYOUT)]} {
  set output_capture [list -clock clk -reference_pin [lindex [all_registers -clock_pins] 0]]
} else {
  set output_capture [list -clock $port_clock]
}

# PORTS OF THE BLOCK
# The ports of lbv_top count from the clock edge at its own ports, so a unit
# that takes them straight from there keeps them on that edge. Its tree then
# counts against the hold of these inputs and for their setup, as it does in
# the block. The reset synchronizer is the only unit that sees the block's
# reset.
set block_inputs [get_ports -quiet -filter {direction == input} \
  {s_axis_syn_* m_axis_res_* s_axil_* m_axi_*}]
set block_outputs [get_ports -quiet -filter {direction == output} \
  {s_axis_syn_tready m_axis_res_* s_axil_* m_axi_* irq}]
if {[current_design] eq "lbv_reset_sync"} {
  set reset_clock clk
} else {
  set reset_clock $port_clock
}

# DEFAULT BUDGETS
# Each port is given a third of the cycle outside the block at most. The
# minimums follow at the end, because a delay set later without -add_delay
# replaces those of other clocks. In lbv_top every port is the block's own.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set unit_inputs [delete_from_list $data_inputs $block_inputs]
set unit_outputs [delete_from_list [all_outputs] $block_outputs]
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock $port_clock -max [expr {0.33 * $clock_period}] $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay {*}$output_capture -max [expr {0.33 * $clock_period}] $unit_outputs
}
if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk -max [expr {0.33 * $clock_period}] $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk -max [expr {0.33 * $clock_period}] $block_outputs
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# PORT PAIRS
# A port that one unit drives from a register or a macro and another reads
# is split three ways. The driver's layout gets its own share up to its port,
# against the real load of the wire and the readers' pins. The wire between
# the two units and the skew between their trees get a share of their own,
# because neither layout contains them. The reader's layout gets the rest of
# the cycle, so the three shares add up to exactly one period.
# $driver: from the driver's clock to its port, with the setup uncertainty,
# which both layouts take
# $wire: the wire's own delay beyond the lumped load, and the skew
# $load: what the driver's port drives, in fF
proc set_port_pair {inputs outputs driver wire load} {
  global clock_period port_clock output_capture
  set input_ports [get_ports -quiet -filter {direction == input} $inputs]
  if {[llength $input_ports] > 0} {
    set_input_delay -clock $port_clock -max [expr {$driver + $wire}] $input_ports
  }
  set output_ports [get_ports -quiet -filter {direction == output} $outputs]
  if {[llength $output_ports] > 0} {
    set_output_delay {*}$output_capture -max [expr {$clock_period - $driver}] $output_ports
    set_load $load $output_ports
  }
}

# Wires between units are taken on M6 and M7, at the platform's 12.2 ohm and
# 0.162 fF a micrometre, and each reader's port as 1 fF, the input buffer
# that layout places there. The block is not assembled, so the lengths are
# estimates. The full-size netlist has 997,069 um2 of cells and macros, some
# 1.6 mm across at 40% utilization, about that of the unit layouts. A wire
# between two units is taken as long as the side of the larger die, rounded
# up to 0.1 mm. Up to 0.5 mm it is left unrepeated, and its share is its
# Elmore delay to the far pin (0.5 r c L^2 + r L C_pin). A longer wire is
# faster with a BUFx12f every 0.2 mm, which gives 95 ps a segment at WC with
# the slow library (at 0.7 mm 380 ps against 493 ps unrepeated, at 1.2 mm
# 570 ps against 1.4 ns). Its driver then drives only the first segment and
# its repeater, 35 fF. The trees of two units are balanced only where the
# block is assembled, and we allow 60 ps of skew between them, as much as
# the setup uncertainty.
set pair_skew 60

# A register reaches its port up to some 195 ps after its clock at WC into
# the loads below, and the register whose clock pin captures the outputs can
# see the clock some 15 ps earlier. With the setup uncertainty that makes
# 270 ps, and the share keeps 10 ps more. The register block and the row
# former drive their buses across the die and get 40 ps more again, because
# their readers take the bus and the rows into little logic. The issue hold
# keeps the smaller share, because its reader's scoreboard check is among
# the longest paths of the block.
set register_budget 280
set wide_register_budget 320

# Table bus and template directory, from the register block. The bus reaches
# five units (commit, VNU, record pool, mechanism and schedule paths) and the
# directory three (commit, loader, mechanism path). These are among the
# largest units and fill much of the block, so the farthest reader is taken
# 1.2 mm away, in six segments.
set_port_pair {regs_all_tbl_valid regs_all_tbl[*] regs_gs_tmpl[*] regs_cmt_tmpl[*] regs_pg_tmpl[*]} \
  {regs_all_tbl_valid regs_all_tbl[*] regs_all_tmpl[*]} \
  $wide_register_budget [expr {6 * 95 + $pair_skew}] 35

# Issue hold, from the engine control to the graph store's issue. The issue
# is 241 um across at 24 words and larger at 160, so the wire is taken as
# 0.4 mm: 4.9 kohm and 65 fF, 163 ps.
set_port_pair {eng_gs_issue_hold} {eng_gs_issue_hold} \
  $register_budget [expr {163 + $pair_skew}] 66

# Gathered rows, from the row former to the solver (269 um across), 0.3 mm:
# 3.7 kohm and 49 fF, 93 ps
set_port_pair {rows_osd_valid[*] rows_osd_row[*]} {rows_osd_valid[*] rows_osd_row[*]} \
  $wide_register_budget [expr {93 + $pair_skew}] 50

# Read enable, slot half and slot numbers of the schedule path. The schedule
# path takes all three straight into flops, so most of the cycle is left to
# the mechanism path, whose slot numbers leave its RAM's macros through the
# wrapper's read select some 585 ps after the macro's clock at WC into the
# pair's load, and whose enable fans out from its stage 1 valid. The
# schedule path is 705 um across and the mechanism path 605 um, so the wire
# is 0.7 mm in four segments.
set_port_pair {rd_en rd_half rd_slot[*]} {mech_sched_rd_en mech_sched_rd_half mech_sched_rd_slot[*]} \
  900 [expr {4 * 95 + $pair_skew}] 35

# RESET
# The reset net is unbuffered before placement, so the reset port and the
# asynchronous clear pins are left untimed until then. Paths from the
# synchronized reset into data logic are still timed.
set_input_delay -clock $reset_clock -max [expr {0.33 * $clock_period}] [get_ports rst_n]
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]

# MINIMUM DELAYS
# Input minimums of ports between units take the virtual clock's earliest
# arrival. Outputs stay on the clock edge, because a hold check against the
# virtual clock would take its latest arrival at WC and fail every output at
# BC. The hold of a path between two units is checked at the input of the
# unit that reads it.
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock $port_clock -min 40 -add_delay $unit_inputs
}
if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk -min 40 -add_delay $block_inputs
}
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_input_delay -clock $reset_clock -min 40 -add_delay [get_ports rst_n]
}
set_output_delay -clock clk -min 10 -add_delay [all_outputs]
