`verilator_config
// Clock gate model: the latch is the intended transparent-low enable latch
lint_off -rule LATCH -file "*/bae_clock_gate.sv"
