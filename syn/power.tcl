# Power of a synthesized netlist at the typical corner, with switching activity from simulation (OpenSTA)
set build $::env(BAE_BUILD)
set label $::env(BAE_NETLIST_LABEL)
set activity_file $::env(BAE_ACTIVITY)
set target_mw $::env(BAE_POWER_TARGET_MW)

proc fail {message} {
  puts "power $::build, $::label: FAIL, $message"
  exit 1
}

read_liberty $::env(BAE_LIBERTY)
read_verilog $::env(BAE_NETLIST)
link_design [expr {[info exists ::env(BAE_TOP)] ? $::env(BAE_TOP) : "bae_top"}]
read_sdc [file join [file dirname [info script]] constraint.sdc]

# Activity of every cell output and port. OpenSTA gives each load pin the
# activity of its driver.
if {![file readable $activity_file]} {
  fail "cannot read $activity_file"
}
if {[catch {read_vcd -scope $::env(BAE_VCD_SCOPE) $activity_file} message]} {
  fail "read_vcd: $message"
}

# Share of nets annotated, counted at their drivers
set origins [dict create]
set drivers 0
set outputs {}
foreach pin [get_pins -hierarchical -filter "direction == output" *] {
  if {![get_property $pin is_hierarchical]} {
    lappend outputs $pin
  }
}
set pins $outputs
foreach port [all_inputs] {
  lappend pins [sta::get_port_pin $port]
}
foreach pin $pins {
  dict incr origins [lindex [get_property $pin activity] 2]
  incr drivers
}
set driven [expr {[dict exists $origins vcd] ? [dict get $origins vcd] : 0}]
if {$driven == 0} {
  fail "no net annotated from $activity_file"
}
report_activity_annotation
puts [format "annotated nets: %d of %d (%.1f%%)" $driven $drivers [expr {100.0 * $driven / $drivers}]]
foreach origin [lsort [dict keys $origins]] {
  puts [format "  nets with %s activity: %d" $origin [dict get $origins $origin]]
}

# Every net but the clock must take its activity from the run
foreach origin [dict keys $origins] {
  if {$origin ni {vcd clock}} {
    fail "[dict get $origins $origin] nets with $origin activity"
  }
}

# Totals
report_power

# Units, with the part that remains when only the clocks toggle
set units [dict create]
set file [open $::env(BAE_UNITS)]
while {[gets $file line] >= 0} {
  dict set units [lindex $line 0] [lindex $line 1]
}
close $file

# Cell classes
proc cell_class {name ref} {
  if {[string match "*df*" $ref]} {
    if {[string match "*g_copy*/*" $name]} {
      return "copy flops"
    }
    return "other flops"
  } elseif {[string match "*lgcp*" $ref]} {
    return "clock gates"
  } elseif {[string match "sg13g2_buf_*" $ref] || [string match "sg13g2_inv_*" $ref]} {
    return "buffers/inverters"
  } elseif {[string match "sg13g2_tie*" $ref]} {
    return "tie cells"
  }
  return "logic"
}

# Power summed per unit and per cell class. With BAE_INSTANCE_POWER set, the
# full pass keeps the power of every cell and the clock pass writes it out
# with its clock part, for dv/power/mac_split.py.
proc group_power {units {pass ""}} {
  set scene [sta::cmd_scene]
  set sums [dict create]
  set missing 0
  foreach inst [sta::network_leaf_instances] {
    set name [get_full_name $inst]
    if {[dict exists $units $name]} {
      set unit [dict get $units $name]
    } else {
      set unit unassigned
      incr missing
    }
    set class [cell_class $name [get_property $inst ref_name]]
    lassign [sta::instance_power $inst $scene] internal switching leakage total
    if {$pass == "full"} {
      dict set ::instance_power $name [list $internal $switching $leakage]
    } elseif {$pass == "clock"} {
      puts $::instance_file [format "%s %s %s %.6e %.6e %.6e %.6e" $name [get_property $inst ref_name] $unit\
        {*}[dict get $::instance_power $name] [expr {$internal + $switching}]]
    }
    foreach group [list "unit,$unit" "class,$class"] {
      dict incr sums "$group,cells"
      foreach field {internal switching leakage total} value [list $internal $switching $leakage $total] {
        if {[dict exists $sums "$group,$field"]} {
          set value [expr {[dict get $sums "$group,$field"] + $value}]
        }
        dict set sums "$group,$field" $value
      }
    }
  }
  return [list $sums $missing]
}

set instance_pass [expr {[info exists ::env(BAE_INSTANCE_POWER)] ? "full" : ""}]
set instance_power [dict create]
lassign [group_power $units $instance_pass] full missing

# Every data net keeps its level and stops toggling, set at its driver
set still {}
foreach pin $outputs {
  if {![sta::is_clock $pin]} {
    lappend still $pin [lindex [get_property $pin activity] 1]
  }
}
foreach {pin duty} $still {
  sta::set_power_pin_activity $pin 0.0 $duty
}
foreach port [all_inputs -no_clocks] {
  sta::set_power_input_port_activity $port 0.0 [lindex [get_property [sta::get_port_pin $port] activity] 1]
}
if {$instance_pass != ""} {
  set instance_file [open $::env(BAE_INSTANCE_POWER) w]
  puts $instance_file "# cell type unit internal switching leakage clock (W)"
  set instance_pass clock
}
lassign [group_power $units $instance_pass] clock_only unused
if {$instance_pass != ""} {
  close $instance_file
  unset instance_power
}

proc mw {watts} {
  return [format "%8.3f" [expr {$watts * 1e3}]]
}

proc group_table {kind title full clock_only} {
  set names {}
  foreach key [dict keys $full] {
    lassign [split $key ,] group name
    if {$group == $kind} {
      lappend names $name
    }
  }
  puts ""
  puts $title
  puts [format "%-18s %7s %8s %8s %8s %8s %8s %8s" $kind cells internal switching leakage total clock data]
  set columns {internal switching leakage total clock data}
  foreach column $columns {
    set sum($column) 0.0
  }
  set cells 0
  foreach name [lsort -unique $names] {
    set key "$kind,$name"
    foreach column {internal switching leakage total} {
      set row($column) [dict get $full "$key,$column"]
    }
    set row(clock) [expr {[dict get $clock_only "$key,internal"] + [dict get $clock_only "$key,switching"]}]
    set row(data) [expr {$row(internal) + $row(switching) - $row(clock)}]
    set line [format "%-18s %7d" $name [dict get $full "$key,cells"]]
    foreach column $columns {
      append line " " [mw $row($column)]
      set sum($column) [expr {$sum($column) + $row($column)}]
    }
    incr cells [dict get $full "$key,cells"]
    puts $line
  }
  set line [format "%-18s %7d" total $cells]
  foreach column $columns {
    append line " " [mw $sum($column)]
  }
  puts $line
  return $sum(total)
}

puts ""
puts "Netlist: $label, with an ideal clock, so without the clock tree of layout, and no extracted wires"
set title "Power per unit (mW). Clock is the dynamic power left with every data pin still, data the rest."
set total [group_table unit $title $full $clock_only]
group_table class "Power per cell class (mW)" $full $clock_only
if {$missing != 0} {
  puts "units: $missing cells without a unit"
}

# Target of the specification, checked by syn/power.mk on the placement start
set total_mw [expr {$total * 1e3}]
if {$total_mw < $target_mw} {
  puts [format "power %s, %s: %.3f mW, under the target of %s mW" $build $label $total_mw $target_mw]
} else {
  puts [format "power %s, %s: %.3f mW, MISSES the target of %s mW" $build $label $total_mw $target_mw]
}
