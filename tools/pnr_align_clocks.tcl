# The virtual clocks of port delays follow the clock tree from the floorplan
# on. The database keeps the setting, so every later step of the flow times
# the ports against the tree as it then stands.
align_virtual_clocks -follow
