# RAM wrappers as black boxes

# Merge the lanes first, so that each lane module is mapped once
source [file join [file dirname [info script]] dedup.tcl]

# Keep every unit a module of its own, so that its cells are counted and timed apart
foreach unit {nbl_host nbl_dma nbl_ratemat nbl_enc nbl_symllr nbl_out nbl_code nbl_ctrl nbl_app
  nbl_perm nbl_vnu nbl_cnu} {
  setattr -mod -set keep_hierarchy 1 "=$unit\$*"
}

# Name every RAM wrapper plainly, as the timing tools read names with brackets differently
set index 0
foreach line [split [tee -q -s result.string select -list-mod nbl_ram_1p* nbl_ram_2p*] "\n"] {
  if {![string match "nbl_ram_*" $line]} {
    continue
  }
  set name [lindex [split $line "$"] 0]_$index
  yosys chtype -map $line $name
  yosys rename $line $name
  incr index
}

# List their ports for the timing model
select nbl_ram_1p* nbl_ram_2p*
write_json -selected $::env(OBJECTS_DIR)/rams.json
select -clear

# Empty them so that each size is timed as a macro
blackbox nbl_ram_1p* nbl_ram_2p*

# Give them a size, which the flow needs to decide which modules to keep
setattr -mod -set gate_cost_equivalent 1 =nbl_ram_1p* =nbl_ram_2p*
