# Port clock aligned with the tree

# Give the virtual clock of the ports the latency of the clock tree at every
# later step, because the neighbouring units see the same tree.
align_virtual_clocks -follow
