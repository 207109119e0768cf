# Hook after the floorplan: port delays on the virtual clock follow the clock tree of the unit, as
# they would face registers of neighbouring units on the same tree. The setting stays in the
# design database for the later steps, and it aligns the virtual clock of each corner's mode with
# that corner's tree (LPN-0100 is logged once per mode).
align_virtual_clocks -follow
