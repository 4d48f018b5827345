# The virtual clocks of port delays follow the clock tree from the floorplan
# on. Their late latency is the latest arrival at WC, so that no input is
# launched before a register of the unit sees the clock at either corner.
# The database keeps the setting, so every later step of the flow times the
# ports against the tree as it then stands.
align_virtual_clocks -follow -late_arrivals
