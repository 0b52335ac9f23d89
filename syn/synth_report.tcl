# Cell and flop counts, per unit too, and worst slack per corner of a synthesized netlist (OpenSTA)
set library_dir $::env(BAE_LIBRARY_DIR)

define_corners slow fast
read_liberty -corner slow $library_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $library_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
set top [expr {[info exists ::env(BAE_TOP)] ? $::env(BAE_TOP) : "bae_top"}]
read_verilog $::env(BAE_NETLIST)
link_design $top
read_sdc [file join [file dirname [info script]] constraint.sdc]

# Before placement one vote cell drives every reset pin of its domain, so
# the reset nets show tens of nanoseconds. We leave their recovery, removal
# and data paths to the layout flow, which buffers them.
set sta_recovery_removal_checks_enabled 0
set_disable_timing [get_cells -hierarchical *u_vote.u_or]

# Counts
set cells [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]
set buffers [llength [get_cells -hierarchical -filter "ref_name =~ sg13g2_buf_*" *]]
set flops [llength [all_registers -edge_triggered]]
puts [format "cells %d, of which %d buffers, flops %d" $cells $buffers $flops]

# Counts per unit
# Units are kept modules in the netlist, so a leaf cell belongs to the unit
# named by the first level of its instance path.
set units [dict create bae_top {
  u_input_capture           "input capture"
  u_sequencer               "sequencer"
  u_weight_store            "weight store"
  u_mac_array.u_conv_layer  "conv layer"
  u_mac_array.u_dense_layer "dense layer"
  u_framer                  "framer"
  u_i2c_target              "I2C target"
  u_fcmd_decoder            "fast-command decoder"
  u_cfg_reset               "reset synchronizers"
  u_core_reset              "reset synchronizers"
} bae_classifier {
  u_link_receiver           "link receiver"
  u_decision_sequencer      "decision sequencer"
  u_tree_store              "tree store"
  u_tree_evaluator          "tree evaluator"
  u_score_unit              "score unit"
  u_classifier_regs         "I2C target"
  u_reset                   "reset synchronizer"
}]
set units [dict get $units $top]
set registers {}
foreach register [all_registers -edge_triggered] {
  dict set registers [get_full_name $register] 1
}
set unit_stats {}
foreach name [lsort -unique [dict values $units]] {
  dict set unit_stats $name {0 0 0.0}
}
dict set unit_stats "top level" {0 0 0.0}
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  set path [get_full_name $cell]
  set instance [lindex [split $path /] 0]
  set name [expr {[dict exists $units $instance] ? [dict get $units $instance] : "top level"}]
  lassign [dict get $unit_stats $name] count flop_count area
  incr count
  if {[dict exists $registers $path]} {
    incr flop_count
  }
  set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
  dict set unit_stats $name [list $count $flop_count $area]
}
puts [format "%-22s %9s %8s %12s" unit cells flops "area um2"]
dict for {name stats} $unit_stats {
  lassign $stats count flop_count area
  if {$count == 0 && $name ne "top level"} {
    error "no cells found for the $name, so the units are not kept in the netlist"
  }
  puts [format "%-22s %9d %8d %12.0f" $name $count $flop_count $area]
}

# Worst slack
foreach corner {slow fast} {
  set scene [sta::find_scene $corner]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 3]
  set hold [sta::format_time [sta::worst_slack_scene $scene min] 3]
  puts [format "as synthesized, %s corner: setup slack %s ns, hold slack %s ns" $corner $setup $hold]
}

report_checks -path_delay max -scenes slow -digits 3
report_checks -path_delay min -scenes fast -digits 3
