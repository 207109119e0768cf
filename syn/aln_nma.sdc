# One clock at 575 MHz, times in ps
set clock_period 1739
set clock_uncertainty 30

# Pin budgets as fractions of the period (syn/README.rst, Port budgets). The blocks outside keep
# the rule of the units inside: the output delay at a driver and the input delay at its receiver
# add up to 1.05 of the period. No input pin reaches an output pin without a register.
set budget_in 0.50
set budget_out 0.55
set budget_min 40

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {$budget_in * $clock_period}] -clock clk $data_inputs
set_input_delay -min $budget_min -clock clk $data_inputs
set_output_delay -max [expr {$budget_out * $clock_period}] -clock clk [all_outputs]
set_output_delay -min $budget_min -clock clk [all_outputs]

# Pins are driven and loaded as by a port buffer of the block outside
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The reset input only reaches the synchronizer, whose flops it clears asynchronously
set_false_path -from [get_ports rst_ni]
