# ports count from the clock at the unit's own registers, at every step and corner
align_virtual_clocks -follow
