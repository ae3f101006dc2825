# Cell statistics of the synthesized netlist

set top $::env(SYN_TOP)
set reports $::env(SYN_REPORTS)

# Read the cells as black boxes with their areas
set liberty_args {}
foreach lib $::env(SYN_LIBS) {
  yosys read_liberty -lib $lib
  lappend liberty_args -liberty $lib
}
yosys read_liberty -lib $reports/rams.lib
lappend liberty_args -liberty $reports/rams.lib

# Count cells and area per module
yosys read_verilog $::env(SYN_NETLIST)
yosys hierarchy -check -top $top
yosys tee -q -o $reports/stat.json stat -json {*}$liberty_args -top $top
