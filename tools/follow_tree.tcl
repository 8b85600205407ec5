# the flow's PNR_ALIGN_VIRTUAL_CLOCKS is not read, so the ports' virtual clock is set here to follow the tree
align_virtual_clocks -follow
