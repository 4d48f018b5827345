# Time the reset from here on, after the placement has buffered its net. The
# constraints leave the reset port and the asynchronous clear pins untimed
# before placement, because the net is bare until then.
# The prior generator's lane has no reset, and the command stops the flow on
# an empty list, so a unit without one skips it.
if { [llength [get_ports -quiet rst_n]] > 0 } {
  unset_path_exceptions -from [get_ports rst_n]
  unset_path_exceptions -to [all_registers -async_pins]
}
