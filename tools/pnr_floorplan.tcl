# Port delays refer to the virtual clock clk_io, which stands for neighbours
# on the same tree, so it takes the latency of this tree at every step.
align_virtual_clocks -follow
