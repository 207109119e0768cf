# One clock at 575 MHz, times in ps
set clock_period 1739
set input_max [expr {0.30 * $clock_period}]
set input_min 40
set output_max [expr {0.30 * $clock_period}]
set output_min 40

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 30 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset input only reaches the synchronizer, whose flops it clears asynchronously
set_false_path -from [get_ports rst_ni]
