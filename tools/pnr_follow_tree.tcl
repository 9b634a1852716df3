# Port clock aligned with the tree

# Keep the virtual clock of the port delays at the arrival of the clock at
# the registers from the tree onwards, and in every later step
align_virtual_clocks -follow
