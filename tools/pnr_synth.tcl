# Synthesis settings of the layout flow, read before the design is linked

# A RAM macro whose outputs nothing reads stays, as the RTL places it. Equivalence compares the
# macros at their pins and cannot pair a macro of the reference with none in the netlist.
set_design_rules -keep_macros
