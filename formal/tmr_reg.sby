[tasks]
copy0
copy1
copy2

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f rtl/bae_small.f bae_tmr_reg_check.sv --top bae_tmr_reg_check
proc
opt_clean

# Upset copy
copy0: select -set upset w:u_dut.g_copy?0?.u_copy.q_q
copy1: select -set upset w:u_dut.g_copy?1?.u_copy.q_q
copy2: select -set upset w:u_dut.g_copy?2?.u_copy.q_q
select -assert-count 1 @upset
cutpoint @upset
opt_clean
select -assert-none @upset %ci1 t:$aldff t:$adff t:$dff %u %u %i
prep -top bae_tmr_reg_check

[files]
rtl ../rtl
bae_tmr_reg_check.sv
