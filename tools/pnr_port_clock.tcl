# Flow hook after the floorplan: the virtual clock of the port delays follows
# the arrival of the clock at the registers from here on, and the design
# database keeps the setting for the later steps.
align_virtual_clocks -follow
