# Whole-build timing, 450 MHz

current_design $::env(DESIGN_NAME)

set clk_period 2222
set input_max 450
set input_min 50
set output_max 450
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Reset has no buffer tree before placement, so it is left untimed here and
# its fanout is timed once the flow has buffered it.
set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
