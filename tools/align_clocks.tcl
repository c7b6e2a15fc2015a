# port delays follow the unit's clock tree, as the registers of its neighbours would see it
align_virtual_clocks -follow
