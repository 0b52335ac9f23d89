# Elaboration check: no unintended latch, combinational loop, undriven or multiply driven net
set file_list $::env(BAE_FILE_LIST)
set top $::env(BAE_TOP)
yosys read_slang -f $file_list --top $top --keep-hierarchy
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# The clock gate model holds the only intended latch
yosys select -assert-none */t:\$dlatch */t:\$adlatch */t:\$dlatchsr %u %u bae_clock_gate*/* %d
yosys check -assert

yosys flatten
yosys opt_clean
yosys check -assert
