`verilator_config
// The testbench flips register copies, so they have a second writer
lint_off -rule MULTIDRIVEN -file "*/bae_tmr_copy.sv" -match "*'q_q'*"
// It also flips live flags and pipeline registers and forces the gate latches
lint_off -rule MULTIDRIVEN -file "*/bae_gated_group.sv" -match "*'group_q'*"
lint_off -rule MULTIDRIVEN -file "*/bae_gated_group.sv" -match "*'live_q'*"
lint_off -rule MULTIDRIVEN -file "*/bae_clock_gate.sv" -match "*'enable_latched'*"
