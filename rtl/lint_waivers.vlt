`verilator_config
// Clock gate model: the latch is the intended transparent-low enable latch
lint_off -rule LATCH -file "*/bae_clock_gate.sv"
// Package constants describe both builds and the whole map; not every one is used in every build
lint_off -rule UNUSEDPARAM -file "*/bae_pkg.sv"
