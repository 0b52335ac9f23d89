`verilator_config
// The testbench flips register copies, so they have a second writer
lint_off -rule MULTIDRIVEN -file "*/bae_tmr_copy.sv" -match "*'q_q'*"
