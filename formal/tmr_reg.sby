[tasks]
copy0 plain
copy1 plain
copy2 plain
gated_copy0 gated
gated_copy1 gated
gated_copy2 gated
gate0 gated
gate1 gated
gate2 gated

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
plain: read_slang -D FORMAL -f rtl/bae_small.f bae_tmr_reg_check.sv --top bae_tmr_reg_check
gated: read_slang -D FORMAL -G CLOCK_ON_CHANGE=1 -f rtl/bae_small.f bae_tmr_reg_check.sv --top bae_tmr_reg_check
proc
opt_clean

# Gated copies become enabled flops on the core clock
formalff -declockgate
opt_clean
select -assert-none t:$dlatch

# Upset copy, free in every cycle, which also covers any edge its gate gives
# or misses
copy0: select -set upset w:u_dut.g_copy?0?.u_copy.q_q
copy1: select -set upset w:u_dut.g_copy?1?.u_copy.q_q
copy2: select -set upset w:u_dut.g_copy?2?.u_copy.q_q
gated_copy0: select -set upset w:u_dut.g_copy?0?.u_copy.q_q
gated_copy1: select -set upset w:u_dut.g_copy?1?.u_copy.q_q
gated_copy2: select -set upset w:u_dut.g_copy?2?.u_copy.q_q

# Or an upset gate, whose enable is free in every cycle, so the copy's flops
# take extra or missed edges
gate0: select -set upset w:u_dut.g_copy?0?.u_copy.g_gated.change
gate1: select -set upset w:u_dut.g_copy?1?.u_copy.g_gated.change
gate2: select -set upset w:u_dut.g_copy?2?.u_copy.g_gated.change

select -assert-count 1 @upset
cutpoint @upset
opt_clean
copy0: select -assert-none @upset %ci1 t:$aldff t:$adff t:$dff %u %u %i
copy1: select -assert-none @upset %ci1 t:$aldff t:$adff t:$dff %u %u %i
copy2: select -assert-none @upset %ci1 t:$aldff t:$adff t:$dff %u %u %i
gated_copy0: select -assert-none @upset %ci1 t:$aldff t:$adff t:$adffe t:$dff t:$dffe %u %u %u %u %i
gated_copy1: select -assert-none @upset %ci1 t:$aldff t:$adff t:$adffe t:$dff t:$dffe %u %u %u %u %i
gated_copy2: select -assert-none @upset %ci1 t:$aldff t:$adff t:$adffe t:$dff t:$dffe %u %u %u %u %i
prep -top bae_tmr_reg_check

[files]
rtl ../rtl
bae_tmr_reg_check.sv
