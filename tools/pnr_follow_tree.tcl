# Port clock aligned with the tree

# Keep the virtual clock of the port delays at the arrival of the clock at
# the registers from the tree onwards, and in every later step. The late
# latency is the last late arrival, because the default, the last early
# one, times input setup and output hold at WC a few picoseconds short.
align_virtual_clocks -follow -late_arrivals
