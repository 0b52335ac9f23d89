[tasks]
small_mask0 segment small
small_mask1 segment small
small_mask2 segment small
small_mask3 segment small
small_mask4 segment small
large_mask0 segment large
large_mask1 segment large
large_mask2 segment large
small_store store small
large_store store large

[options]
mode prove
depth 1
segment: timeout 300
large_store: timeout 900
small_store: timeout 300

[engines]
smtbmc bitwuzla

[script]
# One segment of each kind, with the number of kinds the build has
small_mask0: read_slang -D FORMAL -G MASK=0 -G MASKS=5 -f rtl/bae_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask1: read_slang -D FORMAL -G MASK=1 -G MASKS=5 -f rtl/bae_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask2: read_slang -D FORMAL -G MASK=2 -G MASKS=5 -f rtl/bae_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask3: read_slang -D FORMAL -G MASK=3 -G MASKS=5 -f rtl/bae_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask4: read_slang -D FORMAL -G MASK=4 -G MASKS=5 -f rtl/bae_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask0: read_slang -D FORMAL -G MASK=0 -G MASKS=3 -f rtl/bae_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask1: read_slang -D FORMAL -G MASK=1 -G MASKS=3 -f rtl/bae_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask2: read_slang -D FORMAL -G MASK=2 -G MASKS=3 -f rtl/bae_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter

# Whole stores, with the segment facts assumed
small_store: read_slang -D FORMAL --blackboxed-module bae_weight_copy -f rtl/bae_small.f bae_weight_store_miter.sv --top bae_weight_store_miter
large_store: read_slang -D FORMAL --blackboxed-module bae_weight_copy -f rtl/bae_large.f bae_weight_store_miter.sv --top bae_weight_store_miter
proc
opt_clean

# Every gated copy becomes an enabled flop on the core clock
formalff -declockgate
opt_clean
select -assert-none t:$dlatch

# The item copies of both stores are read as black boxes, and the voter and
# mismatch outputs of every segment become free values in every cycle
store: select -assert-count 384 t:bae_weight_copy
store: cutpoint -blackbox
store: select -set cut w:u_reference.*.u_segment.voted_o w:u_faulty.*.u_segment.voted_o w:*.u_segment.mismatch %u %u
store: select -assert-count 256 @cut
store: cutpoint @cut
store: opt_clean
store: select -assert-none t:bae_weight_copy
segment: prep -top bae_weight_segment_miter
store: prep -top bae_weight_store_miter

[files]
rtl ../rtl
bae_weight_segment_miter.sv
bae_weight_store_miter.sv
