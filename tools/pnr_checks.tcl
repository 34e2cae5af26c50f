# Port clock handed to the checks

# End the alignment of the virtual clocks, so that the checks can give the port
# clock the tree latency of each corner in turn. Until they do, the latencies
# stay at the last aligned values.
align_virtual_clocks -stop
