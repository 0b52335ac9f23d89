[tasks]
small_prove small prove
large_prove large prove
small_cover small cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
# The tree store, the evaluator and the register file are cut, so the banks,
# the leaves, the trigger enable and the item writes are free in every cycle
small: read_slang -D FORMAL --blackboxed-module bae_tree_store --blackboxed-module bae_tree_evaluator --blackboxed-module bae_classifier_regs -f rtl/bae_classifier_small.f bae_classifier_latency.sv --top bae_classifier_latency
large: read_slang -D FORMAL --blackboxed-module bae_tree_store --blackboxed-module bae_tree_evaluator --blackboxed-module bae_classifier_regs -f rtl/bae_classifier_large.f bae_classifier_latency.sv --top bae_classifier_latency
select -assert-count 3 t:bae_tree_store t:bae_tree_evaluator t:bae_classifier_regs %u %u
cutpoint -blackbox
proc
opt_clean

# Gated registers become enabled flops on the core clock
formalff -declockgate
opt_clean
select -assert-none t:$dlatch
prep -top bae_classifier_latency

[files]
rtl ../rtl
bae_classifier_latency.sv
