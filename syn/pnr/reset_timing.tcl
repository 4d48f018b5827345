# Time the reset from here on, after the placement has buffered its net. The
# constraints leave the reset port and the asynchronous clear pins untimed
# before placement, because the net is bare until then.
unset_path_exceptions -from [get_ports rst_n]
unset_path_exceptions -to [all_registers -async_pins]
