# laypnr hook before the floorplan: the virtual clocks of the port delays take
# the latency of the unit's own tree at every later step
align_virtual_clocks -follow
