# Flattened netlist for Verilator: the cells as Yosys reads them from Liberty
set netlist $::env(BAE_NETLIST)
set liberty $::env(BAE_LIBERTY)
set flat $::env(BAE_FLAT)
set here [file dirname [info script]]

yosys read_liberty -ignore_miss_func $liberty
yosys read_verilog $here/sg13g2_lgcp_1.v
yosys read_verilog $netlist
yosys hierarchy -check -top bae_top
yosys proc

# Kept hierarchies are flattened too, so every flop state is a register of
# bae_top named after its cell
yosys setattr -mod -unset keep_hierarchy
yosys flatten
yosys hierarchy -top bae_top
yosys opt_clean
yosys write_verilog -noattr $flat
