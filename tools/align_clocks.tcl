# Layout hook: the virtual clock of the port delays follows the clock tree
align_virtual_clocks -follow
