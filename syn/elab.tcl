# Elaboration check: no unintended latch, combinational loop, undriven or multiply driven net
set build $::env(BAE_BUILD)
yosys read_slang -f rtl/bae_${build}.f --top bae_top --keep-hierarchy
yosys hierarchy -check -top bae_top
yosys proc
yosys opt_clean

# The clock gate model holds the only intended latch
yosys select -assert-none */t:\$dlatch */t:\$adlatch */t:\$dlatchsr %u %u bae_clock_gate*/* %d
yosys check -assert

yosys flatten
yosys opt_clean
yosys check -assert
