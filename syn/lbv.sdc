# CLOCK (times in ps and loads in fF, as in the cell libraries)
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Margin for jitter and skew until the clock tree is built
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORTS
# Each port is given a third of the cycle outside the block at most. The
# minimums for hold follow at the end, because a delay set later without
# -add_delay replaces those of other clocks.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -clock clk -max [expr {0.33 * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.33 * $clock_period}] [all_outputs]

# A unit laid out or synthesized alone sees these inputs straight from a
# register of another unit (the table bus from the register block's bus
# register, the issue hold from the engine control, the slot half of the
# prior generator's schedule path from the stage 1 register of the prior
# generator, the gathered rows from the row former's output register), so they get that register's clock-to-q at the slow corner into
# some 12 fF instead of a third of the cycle. No port of the block is among
# them.
set register_inputs [get_ports -quiet -filter {direction == input} \
  {regs_all_tbl_valid regs_all_tbl[*] eng_gs_issue_hold rd_half rows_osd_valid[*] rows_osd_row[*]}]
if {[llength $register_inputs] > 0} {
  set_input_delay -clock clk -max 150 $register_inputs
}

# The schedule path of the prior generator alone sees its slot numbers
# straight from the mechanism RAM's read data, so they get the macro's
# clock-to-output of 218 ps and some wire instead of a third of the cycle.
# The slot values it selects with them are registered inside the unit, so
# its slot value outputs keep the default budget.
set ram_inputs [get_ports -quiet -filter {direction == input} {rd_slot[*]}]
if {[llength $ram_inputs] > 0} {
  set_input_delay -clock clk -max 250 $ram_inputs
}

# The graph store alone sees the template directory straight from the register block's
# directory registers, so it gets the same clock-to-q.
set directory_inputs [get_ports -quiet -filter {direction == input} {regs_gs_tmpl[*]}]
if {[llength $directory_inputs] > 0} {
  set_input_delay -clock clk -max 150 $directory_inputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# RESET
# The reset net is unbuffered before placement, so the reset port and the
# asynchronous clear pins are left untimed until then. Paths from the
# synchronized reset into data logic are still timed.
set_input_delay -clock clk -max [expr {0.33 * $clock_period}] [get_ports rst_n]
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]

# MINIMUM DELAYS
# A unit alone takes its input minimums against a virtual clock that layout
# aligns to the arrival of the clock at the unit's registers, since each of
# its inputs comes from a register under the same tree. Against the ideal edge
# the hold repair would pad every input path by the depth of the tree.
# Outputs stay on the clock edge, because the virtual clock has one latency
# for both corners, and the slow corner's would fail every output at the fast
# corner. The block's own ports keep their minimums.
if {[current_design] eq "lbv_top"} {
  set input_min_clock clk
} else {
  create_clock -name clk_neighbour -period $clock_period
  set input_min_clock clk_neighbour
}
set_input_delay -clock $input_min_clock -min 40 -add_delay \
  [delete_from_list [all_inputs -no_clocks] $ram_inputs]

# The slot numbers of the schedule path cannot change before the mechanism
# RAM's clock to output, 218 ps in the platform's only macro corner, so their
# minimum is taken just under it. With the usual 40 ps the hold repair put
# some 260 ps of buffers at the end of the unit's longest setup path. They
# are left out of the line above, because two minimums of one clock merge to
# the smaller.
if {[llength $ram_inputs] > 0} {
  set_input_delay -clock $input_min_clock -min 200 -add_delay $ram_inputs
}
set_output_delay -clock clk -min 10 -add_delay [all_outputs]
