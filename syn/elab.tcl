# Elaboration check: latches, loops, undriven and multiply driven nets
set top $::env(TOP)
set rtl_f $::env(RTL_F)
set extra [expr {[info exists ::env(ELAB_EXTRA)] ? $::env(ELAB_EXTRA) : ""}]

# Read the design, with a wrapper and its parameters for a build other than the default
yosys read_slang -D SYNTHESIS -I rtl -f $rtl_f {*}$extra --top $top
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# Find latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Find loops, undriven and multiply driven nets
yosys flatten
yosys opt_clean
yosys check -assert -noinit
yosys log "elab: $top clean"
