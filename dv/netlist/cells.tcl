# Liberty cells as Verilog modules, for the unflattened Verilator bench
yosys read_liberty -ignore_miss_func $::env(BAE_LIBERTY)
yosys write_verilog -noattr $::env(BAE_CELLS)
