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
copy0: read_slang -D FORMAL -G UPSET_COPY=0 -f rtl/bae_small.f bae_weight_store_miter.sv --top bae_weight_store_miter
copy1: read_slang -D FORMAL -G UPSET_COPY=1 -f rtl/bae_small.f bae_weight_store_miter.sv --top bae_weight_store_miter
copy2: read_slang -D FORMAL -G UPSET_COPY=2 -f rtl/bae_small.f bae_weight_store_miter.sv --top bae_weight_store_miter
proc
opt_clean

# Every gated copy becomes an enabled flop on the core clock
formalff -declockgate
opt_clean
select -assert-none t:$dlatch

# Copies of the unchecked segments, both stores
select -set checked w:*.g_bank?0?.g_segment?0?.* w:*.g_bank?1?.g_segment?10?.* w:*.g_bank?1?.g_segment?30?.* %u %u
select -set others w:*.g_copy*.item_q @checked %d
select -assert-count 366 @others
cutpoint @others

# Upset copy of the checked segments and of the scrub pointer
copy0: select -set copy w:*.g_copy?0?.u_copy.*
copy1: select -set copy w:*.g_copy?1?.u_copy.*
copy2: select -set copy w:*.g_copy?2?.u_copy.*
select -set upset w:u_faulty.* @checked %i @copy %i w:*.item_q %i w:u_faulty.u_scrub_pointer.* @copy %i w:*.q_q %i %u
select -assert-count 4 @upset
cutpoint @upset

opt_clean
select -assert-none @others @upset %u %ci1 t:$aldff t:$aldffe t:$adff t:$dff %u %u %u %i
prep -top bae_weight_store_miter

[files]
rtl ../rtl
bae_weight_store_miter.sv
