# Synthesized netlist flattened as layout reads it, as synthesized (BAE_STEPS=synth)
# or after the netlist steps of the flow's floorplan and resize stages (place)
set platform_dir $::env(BAE_PLATFORM_DIR)

define_corners slow fast
read_liberty -corner slow $platform_dir/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $platform_dir/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
read_lef $platform_dir/lef/sg13g2_tech.lef
read_lef $platform_dir/lef/sg13g2_stdcell.lef
read_verilog $::env(BAE_NETLIST)
link_design [expr {[info exists ::env(BAE_TOP)] ? $::env(BAE_TOP) : "bae_top"}]
read_sdc [file join [file dirname [info script]] constraint.sdc]
source $platform_dir/setRC.tcl
set counts [list [sta::network_leaf_instance_count]]

if {$::env(BAE_STEPS) == "place"} {
  # Floorplan: dead logic, tie fanout and the buffers of synthesis. The flow
  # removes these buffers only with REMOVE_ABC_BUFFERS=1.
  eliminate_dead_logic
  repair_tie_fanout -separation 0 [get_lib_pins */sg13g2_tielo/L_LO]
  repair_tie_fanout -separation 0 [get_lib_pins */sg13g2_tiehi/L_HI]
  lappend counts [sta::network_leaf_instance_count]
  remove_buffers
  lappend counts [sta::network_leaf_instance_count]

  # Resize, in the pre-placement mode of synth_repair.tcl because there is no
  # placement to estimate wires from
  set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
  repair_design -pre_placement -match_cell_footprint
  lappend counts [sta::network_leaf_instance_count]
  puts [format "place start: %d cells synthesized, %d after dead logic and tie fanout,\
    %d after remove_buffers, %d after repair_design -pre_placement" {*}$counts]
} elseif {$::env(BAE_STEPS) == "synth"} {
  puts [format "place start: %d cells synthesized, written unchanged" {*}$counts]
} else {
  puts "place start: unknown BAE_STEPS $::env(BAE_STEPS)"
  exit 1
}

write_verilog $::env(BAE_WRITE)
