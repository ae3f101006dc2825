# 400 MHz, ASAP7 units are picoseconds
current_design $::env(DESIGN_NAME)

set clk_period 2500
set io_max 500
set io_min 50

create_clock -name core_clock -period $clk_period [get_ports clk]

# Keep 100 ps of setup margin for jitter and parasitic estimates. Hold is checked on one edge, where jitter does not
# count, so it keeps 20 ps.
set_clock_uncertainty -setup 100 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Port delays, separate minimum and maximum. They count from the clock at a register of the unit, because the
# registers beyond the ports hang on the same clock tree. Counted from the clock root, every input would need about
# 250 ps of hold delay once the tree is built.
set clock_pin [lindex [all_registers -clock_pins] 0]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock core_clock -reference_pin $clock_pin $data_inputs
set_input_delay -min $io_min -clock core_clock -reference_pin $clock_pin $data_inputs
set_output_delay -max $io_max -clock core_clock -reference_pin $clock_pin [all_outputs]
set_output_delay -min $io_min -clock core_clock -reference_pin $clock_pin [all_outputs]

# Reset-tree budget. The synchronized reset leaves the last flop of nbl_sync_reset on the clock and reaches the
# rst_n port of every unit between these two times after the clock at a register of that unit.
set reset_max 800
set reset_min 50

# Take rst_n of the top as a false path, because it reaches only nbl_sync_reset, which releases it on the clock.
# The rst_n of a unit is that synchronized reset, so its release is timed by the recovery and removal checks.
if {$::env(DESIGN_NAME) eq "nbl_top"} {
  set_false_path -from [get_ports rst_n]
} else {
  set_input_delay -max $reset_max -clock core_clock -reference_pin $clock_pin [get_ports rst_n]
  set_input_delay -min $reset_min -clock core_clock -reference_pin $clock_pin [get_ports rst_n]
}
