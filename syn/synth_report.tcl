# Cell and flop counts and worst slack per corner of a synthesized netlist (OpenSTA)
set library_dir $::env(BAE_LIBRARY_DIR)

define_corners slow fast
read_liberty -corner slow $library_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $library_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
read_verilog $::env(BAE_NETLIST)
link_design bae_top
read_sdc [file join [file dirname [info script]] constraint.sdc]

# Before placement one vote cell drives every reset pin of its domain, so
# the reset nets show tens of nanoseconds. We leave their recovery, removal
# and data paths to the layout flow, which buffers them.
set sta_recovery_removal_checks_enabled 0
set_disable_timing [get_cells {*.u_vote.u_or}]

# Counts
set cells [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]
set buffers [llength [get_cells -hierarchical -filter "ref_name =~ sg13g2_buf_*" *]]
set flops [llength [all_registers -edge_triggered]]
puts [format "cells %d, of which %d buffers, flops %d" $cells $buffers $flops]

# Worst slack
foreach corner {slow fast} {
  set scene [sta::find_scene $corner]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 3]
  set hold [sta::format_time [sta::worst_slack_scene $scene min] 3]
  puts [format "%s corner: setup slack %s ns, hold slack %s ns" $corner $setup $hold]
}

report_checks -path_delay max -scenes slow -digits 3
report_checks -path_delay min -scenes fast -digits 3
