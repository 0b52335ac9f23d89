# Baelo-AE timing constraints, one 64 MHz core clock, for bae_top or one unit
set clk_name core_clock
set clk_period 15.625
create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# Jitter of the clock source, and skew left before clock tree synthesis
set_clock_uncertainty -setup 0.3 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.1 [get_clocks $clk_name]

# Chip ports
# Each figure below applies wherever a port of that name exists, at bae_top
# or on the unit that owns it, so a unit laid out alone sees the same budget
# at its chip ports as the whole block.

# Lane words and the fast-command line come from registers of the
# deserializer on the same clock. The maximum allows their clock-to-output
# and a wire across the chip (a quarter of the period). The minimum is a fast
# clock-to-output with the shortest wire.
set lane_ports [get_ports -quiet {lane_word_i* fcmd_i}]

# The I2C pins are asynchronous and meet a two-flop synchronizer first, so
# these delays only bound the wire from the pad ring (a third of the period).
# The address straps are static (i2c_address_i at the top, address_i on the
# I2C target).
set i2c_ports [get_ports -quiet {scl_i sda_i i2c_address_i* address_i*}]

# Resets are asserted asynchronously and released through the reset
# synchronizers. At a block top and on the synchronizer itself rst_ni is the
# chip's reset, and its delays bound the wire from the reset controller.
# Every other unit takes its resets from a synchronizer's voter.
set chip_reset_designs {bae_top bae_classifier bae_reset_sync}
if {[lsearch -exact $chip_reset_designs [current_design]] >= 0} {
  set reset_ports [get_ports -quiet rst_ni]
  set unit_reset_ports {}
} else {
  set reset_ports {}
  set unit_reset_ports [get_ports -quiet {rst_ni rst_cfg_ni core_rst_ni}]
}

# The link nets run from the framer to the link serializer and to the trigger
# classifier's tap, so they get one budget, set by the tap below, which is the
# tighter of the two receivers.
set link_ports [get_ports -quiet {link_word_o* link_sof_o link_valid_o}]

# The SDA pull-down drives the pad, and the bus is far slower than the
# clock. The maximum bounds the wire to the pad ring, and the pad needs no
# hold time.
set sda_ports [get_ports -quiet sda_oe_o]

# The trigger classifier taps the link on the same chip and sees the link
# nets 5.0 ns after the clock edge at the latest and 0.3 ns at the earliest.
# The framer must therefore settle its link ports by 4.3 ns, which leaves
# 0.7 ns for the wire between the blocks, and hold them until 0.3 ns with no
# credit for the wire. The link serializer needs less (settled 4 ns before
# the next edge, held 0.1 ns). The blocks are laid out apart, so the framer
# also drives a load for both receivers' pins and the wire to them.
set tap_ports [get_ports -quiet {link_word_i* link_sof_i link_valid_i}]
set tap_max 5.0
set tap_min 0.3
set tap_wire 0.7
set link_settle [expr {$tap_max - $tap_wire}]
set link_load 0.05

# The decision goes to logic on the same chip that is not timed with the
# classifier. The maximum leaves that logic 30% of the period, and the minimum
# covers its flop's hold time of up to 0.1 ns, as for the link serializer.
set decision_ports [get_ports -quiet decision_o*]

proc bae_delay {command ports max min} {
  upvar clk_name clk_name
  if {[llength $ports] > 0} {
    $command -max $max -clock $clk_name $ports
    $command -min $min -clock $clk_name $ports
  }
}
bae_delay set_input_delay $lane_ports 4.0 0.3
bae_delay set_input_delay [concat $i2c_ports $reset_ports] 5.0 0.3

# A unit's reset leaves the synchronizer's second flop and passes its voter.
# The synchronizer's own layout shows 0.92 ns from the clock edge to its
# output at the slow corner, clock tree included, and 0.33 ns at the fast
# corner, so we take 1.0 ns and 0.3 ns. The reset tree inside the unit is
# then timed by the recovery and removal checks of its own layout.
bae_delay set_input_delay $unit_reset_ports 1.0 0.3

# Output delays count the clock uncertainty against the framer, as setup
# and hold checks apply it at the port
bae_delay set_output_delay $link_ports [expr {$clk_period - 0.3 - $link_settle}] [expr {0.1 - $tap_min}]
if {[llength $link_ports] > 0} {
  set_load $link_load $link_ports
}
bae_delay set_output_delay $sda_ports 5.0 0.0

# Unit ports
# A port between two units leaves 30% of the period to the neighbouring unit
# and the wire. Paths between units are timed whole in make synth. The minimum
# input delay is a fast clock-to-output (2% of the period, 0.31 ns), and the
# minimum output delay gives the receiving flop no hold credit.
proc bae_rest {ports chip_ports} {
  set chip_names {}
  foreach port $chip_ports {
    lappend chip_names [get_full_name $port]
  }
  set rest {}
  foreach port $ports {
    if {[lsearch -exact $chip_names [get_full_name $port]] < 0} {
      lappend rest $port
    }
  }
  return $rest
}
set unit_max [expr {0.3 * $clk_period}]
set unit_min [expr {0.02 * $clk_period}]

# The weight store's readback passes straight through the store, from the I2C
# target's pointer voter back to its shift register. As synthesized at the
# slow corner the target takes 1.4 ns before the store and 0.8 ns after it,
# setup included (make synth), so the store's readback ports get twice those
# figures, which leaves the rest for the wires between the two units. With
# 30% on each side the store's layout missed on this path alone.
set readback_inputs [get_ports -quiet {item_read_addr_i* item_read_bank_i}]
set readback_outputs [get_ports -quiet item_read_data_o*]
bae_delay set_input_delay $readback_inputs 2.8 $unit_min
bae_delay set_output_delay $readback_outputs 1.6 0.0

# Classifier ports
bae_delay set_input_delay $tap_ports $tap_max $tap_min
bae_delay set_output_delay $decision_ports $unit_max -0.1

set chip_inputs [concat $lane_ports $i2c_ports $reset_ports $unit_reset_ports $readback_inputs \
  $tap_ports [get_ports clk_i]]
set chip_outputs [concat $link_ports $sda_ports $readback_outputs $decision_ports]
bae_delay set_input_delay [bae_rest [all_inputs] $chip_inputs] $unit_max $unit_min
bae_delay set_output_delay [bae_rest [all_outputs] $chip_outputs] $unit_max 0.0
