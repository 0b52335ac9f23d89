[tasks]
small_copy0 small copy0
small_copy1 small copy1
small_copy2 small copy2
large_copy0 large copy0
large_copy1 large copy1
large_copy2 large copy2

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
small: read_slang -D FORMAL -f rtl/bae_small.f bae_sequencer_miter.sv --top bae_sequencer_miter
large: read_slang -D FORMAL -f rtl/bae_large.f bae_sequencer_miter.sv --top bae_sequencer_miter
proc
opt_clean

# Upset copy of every voted register
copy0: select -set upset w:u_faulty.*g_copy?0?.u_copy.q_q
copy1: select -set upset w:u_faulty.*g_copy?1?.u_copy.q_q
copy2: select -set upset w:u_faulty.*g_copy?2?.u_copy.q_q
select -assert-min 12 @upset
cutpoint @upset
opt_clean
select -assert-none @upset %ci1 t:$aldff t:$adff t:$dff %u %u %i
prep -top bae_sequencer_miter

[files]
rtl ../rtl
bae_sequencer_miter.sv
