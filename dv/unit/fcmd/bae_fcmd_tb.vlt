`verilator_config
// The testbench forces a copy of a triplicated register to inject an upset
lint_off -rule MULTIDRIVEN -file "*/bae_tmr_copy.sv"
