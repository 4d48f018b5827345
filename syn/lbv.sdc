# CLOCK (times in ps and loads in fF, as in the cell libraries)
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Margin for jitter and skew until the clock tree is built
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORTS OF A UNIT ALONE
# Inside the block each port of a unit is launched or captured by a register
# under the same tree, which a unit alone sees through the virtual clock
# clk_neighbour. Layout gives it the latest arrival of the clock at the
# unit's registers at WC as its late latency and the earliest at BC as its
# early one, and the two serve both corners (see Tools, section Layout).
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

# DEFAULT BUDGETS
# Each port is given a third of the cycle outside the block at most. The
# minimums for hold follow at the end, because a delay set later without
# -add_delay replaces those of other clocks. The block's own outputs keep
# the clock edge in a unit too, because their budget counts from it.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -clock $port_clock -max [expr {0.33 * $clock_period}] $data_inputs
set_output_delay {*}$output_capture -max [expr {0.33 * $clock_period}] [all_outputs]
set block_outputs [get_ports -quiet -filter {direction == output} \
  {s_axis_syn_tready m_axis_res_* s_axil_* m_axi_* irq}]
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk -max [expr {0.33 * $clock_period}] $block_outputs
}

# PORT PAIRS
# A port driven by a register or a macro of another unit takes an input
# budget that covers the driver's measured arrival at the port after its own
# clock, plus the setup uncertainty, which the driver's check takes as well.
# The driver's output budget is the rest of the cycle, so that the two
# layouts together bound the path between them.
proc set_port_pair {inputs outputs budget} {
  global clock_period port_clock output_capture
  set input_ports [get_ports -quiet -filter {direction == input} $inputs]
  if {[llength $input_ports] > 0} {
    set_input_delay -clock $port_clock -max $budget $input_ports
  }
  set output_ports [get_ports -quiet -filter {direction == output} $outputs]
  if {[llength $output_ports] > 0} {
    set_output_delay {*}$output_capture -max [expr {$clock_period - $budget}] $output_ports
  }
}

# A register reaches its port some 140 ps after its clock at WC, in the
# register block and in the mechanism path
set register_budget 250

# Table bus and template directory, from the register block
set_port_pair {regs_all_tbl_valid regs_all_tbl[*] regs_gs_tmpl[*]} \
  {regs_all_tbl_valid regs_all_tbl[*] regs_all_tmpl[*]} $register_budget

# Issue hold, from the engine control
set_port_pair {eng_gs_issue_hold} {eng_gs_issue_hold} $register_budget

# Gathered rows, from the row former
set_port_pair {rows_osd_valid[*] rows_osd_row[*]} {rows_osd_valid[*] rows_osd_row[*]} $register_budget

# Read enable, slot half and slot numbers of the schedule path. The schedule
# path takes all three straight into flops, so most of the cycle is left to
# the mechanism path, whose slot numbers leave its RAM's macros through the
# wrapper's read select some 495 ps after the macro's clock at WC, and whose
# enable fans out from its stage 1 valid.
set_port_pair {rd_en rd_half rd_slot[*]} {mech_sched_rd_en mech_sched_rd_half mech_sched_rd_slot[*]} 900

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# RESET
# The reset net is unbuffered before placement, so the reset port and the
# asynchronous clear pins are left untimed until then. Paths from the
# synchronized reset into data logic are still timed.
set_input_delay -clock $port_clock -max [expr {0.33 * $clock_period}] [get_ports rst_n]
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]

# MINIMUM DELAYS
# Input minimums take the virtual clock's earliest arrival. Outputs stay on
# the clock edge, because a hold check against the virtual clock would take
# its latest arrival at WC and fail every output at BC. The hold of a path
# between two units is checked at the input of the unit that reads it.
set_input_delay -clock $port_clock -min 40 -add_delay [all_inputs -no_clocks]
set_output_delay -clock clk -min 10 -add_delay [all_outputs]
