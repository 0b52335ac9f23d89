[tasks]
small_mask0 small
small_mask1 small
small_mask2 small
small_mask3 small
small_mask4 small
small_mask5 small
small_mask6 small
small_mask7 small
small_mask8 small
small_mask9 small
small_mask10 small
small_mask11 small
large_mask0 large
large_mask1 large
large_mask2 large
large_mask3 large
large_mask4 large
large_mask5 large
large_mask6 large
large_mask7 large
large_mask8 large
large_mask9 large
large_mask10 large
large_mask11 large
large_mask12 large
large_mask13 large
large_mask14 large
large_mask15 large
large_mask16 large
large_mask17 large
large_mask18 large
large_mask19 large
large_mask20 large
large_mask21 large
large_mask22 large
large_mask23 large

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
# One tree-store segment of each kind, with the number of kinds the build has
small_mask0: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=0 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask1: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=1 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask2: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=2 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask3: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=3 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask4: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=4 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask5: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=5 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask6: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=6 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask7: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=7 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask8: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=8 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask9: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=9 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask10: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=10 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
small_mask11: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=11 -G MASKS=12 -f rtl/bae_classifier_small.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask0: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=0 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask1: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=1 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask2: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=2 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask3: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=3 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask4: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=4 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask5: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=5 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask6: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=6 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask7: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=7 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask8: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=8 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask9: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=9 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask10: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=10 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask11: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=11 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask12: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=12 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask13: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=13 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask14: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=14 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask15: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=15 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask16: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=16 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask17: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=17 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask18: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=18 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask19: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=19 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask20: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=20 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask21: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=21 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask22: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=22 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
large_mask23: read_slang -D FORMAL -D BAE_TREE_STORE -G MASK=23 -G MASKS=24 -f rtl/bae_classifier_large.f bae_weight_segment_miter.sv --top bae_weight_segment_miter
proc
opt_clean

# Every gated copy becomes an enabled flop on the core clock
formalff -declockgate
opt_clean
select -assert-none t:$dlatch
prep -top bae_weight_segment_miter

[files]
rtl ../rtl
bae_weight_segment_miter.sv
