# 400 MHz, ASAP7 units are picoseconds
current_design $::env(DESIGN_NAME)

set clk_period 2500
set io_max 500
set io_min 50

create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks core_clock]

# Port delays, separate minimum and maximum
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# Reset is asynchronous and released through the synchronizer
set_false_path -from [get_ports rst_n]
