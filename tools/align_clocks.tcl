# Port clock alignment

# Have the virtual clock of the port delays follow this unit's clock tree from here on
align_virtual_clocks -follow
