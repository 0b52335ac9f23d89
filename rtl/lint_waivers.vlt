`verilator_config
// Clock gate model: the latch is the intended transparent-low enable latch
lint_off -rule LATCH -file "*/bae_clock_gate.sv"
// Package constants describe both builds and the whole map; not every one is used in every build
lint_off -rule UNUSEDPARAM -file "*/bae_pkg.sv"
// The store access decode is combinational, and its clock and reset serve only its assertions
lint_off -rule UNUSEDSIGNAL -file "*/bae_store_access.sv" -match "Signal is not used: 'clk_i'"
lint_off -rule UNUSEDSIGNAL -file "*/bae_store_access.sv" -match "Signal is not used: 'rst_ni'"
// The segment's copies take their clocks from copy_clk_i, and the core clock serves only its assertions
lint_off -rule UNUSEDSIGNAL -file "*/bae_weight_segment.sv" -match "Signal is not used: 'clk_i'"
