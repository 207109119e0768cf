# Engine units at 575 MHz, times in ps. A unit's ports face registers of other units on the same
# clock tree, so port delays count from a virtual clock that layout keeps aligned with the tree.
set clock_period 1739
set input_max [expr {0.30 * $clock_period}]
set input_min 40
set output_max [expr {0.30 * $clock_period}]
set output_min 40

create_clock -name clk -period $clock_period [get_ports clk_i]
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 30 [get_clocks {clk clk_io}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

# The reset net has no buffers until placement has sized it, so the reset port is left untimed
# until then. The clock tree step takes this exception back (pnr/time_reset.tcl), and recovery
# and removal are timed from there on.
set_false_path -from [get_ports rst_ni]
