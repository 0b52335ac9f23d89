[tasks]
small_prove small prove
large_prove large prove
small_cover small cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
small: read_slang -D FORMAL -f rtl/bae_small.f bae_sequencer_recovery.sv --top bae_sequencer_recovery
large: read_slang -D FORMAL -f rtl/bae_large.f bae_sequencer_recovery.sv --top bae_sequencer_recovery
proc
opt_clean

# Gated registers of the stage units become enabled flops on the core clock
formalff -declockgate
opt_clean
select -assert-none t:$dlatch
prep -top bae_sequencer_recovery

[files]
rtl ../rtl
bae_sequencer_recovery.sv
