[tasks]
frames
lane
cover

[options]
frames: mode prove
lane: mode prove
lane: depth 4
cover: mode cover
cover: depth 80
lane: timeout 300
frames: timeout 900
cover: timeout 900

[engines]
frames: abc pdr
lane: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL --blackboxed-module bae_mac_array --blackboxed-module bae_weight_store --blackboxed-module bae_i2c_target -f rtl/bae_small.f bae_latency_check.sv --top bae_latency_check
select -assert-count 3 t:bae_mac_array t:bae_weight_store t:bae_i2c_target %u %u
cutpoint -blackbox
proc
opt_clean

# Gated registers become enabled flops on the core clock
formalff -declockgate
opt_clean
select -assert-none t:$dlatch

# The lane timing is a separate proof, because it slows the frame proof down
frames: select -assert-count 1 */a_aligned_word_timing
frames: chformal -remove */a_aligned_word_timing
lane: select -assert-count 5 */a_first_word_latency */a_frame_words */a_capture_controls */a_framer_controls */a_start_in_run
lane: chformal -assert -remove */a_first_word_latency */a_frame_words */a_capture_controls */a_framer_controls */a_start_in_run
prep -top bae_latency_check

[files]
rtl ../rtl
bae_latency_check.sv
