# Hook after the floorplan: port delays on the virtual clock follow the clock tree of the unit, as
# they would face registers of neighbouring units on the same tree. The setting stays in the
# design database for the later steps.
align_virtual_clocks -follow
