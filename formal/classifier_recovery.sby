[tasks]
small_prove small prove
large_prove large prove
small_cover small cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 16
small: timeout 300
large: timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
small: read_slang -D FORMAL -f rtl/bae_classifier_small.f bae_classifier_recovery.sv --top bae_classifier_recovery
large: read_slang -D FORMAL -f rtl/bae_classifier_large.f bae_classifier_recovery.sv --top bae_classifier_recovery
proc
opt_clean

# Gated word and CRC registers become enabled flops on the core clock
formalff -declockgate
opt_clean
select -assert-none t:$dlatch
prep -top bae_classifier_recovery

[files]
rtl ../rtl
bae_classifier_recovery.sv
