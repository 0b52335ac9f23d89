# Worst slack of a synthesized netlist once repair_design has buffered it (OpenROAD)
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

# Buffering with the platform's excluded cells
# The netlist has no placement, so we use the pre-placement mode, which
# buffers by gain. Placement-based repair sees every pin at one point and
# leaves the reset nets unbuffered.
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set cells_before [sta::network_leaf_instance_count]
repair_design -pre_placement -match_cell_footprint
set cells_after [sta::network_leaf_instance_count]

# Recovery and removal wait for layout, where the reset tree is placed
set sta_recovery_removal_checks_enabled 0

set setup [sta::format_time [sta::worst_slack_scene [sta::find_scene slow] max] 3]
set hold [sta::format_time [sta::worst_slack_scene [sta::find_scene fast] min] 3]
puts [format "buffered: setup slack %s ns (slow corner), hold slack %s ns (fast corner)" \
  $setup $hold]
puts [format "buffered: OpenROAD repair_design -pre_placement added %d buffers,\
  wires from the library wire-load model, ideal clock, no hold repair" \
  [expr {$cells_after - $cells_before}]]

report_checks -path_delay max -scenes slow -digits 3 -fields {fanout cap slew}
report_checks -path_delay min -scenes fast -digits 3
