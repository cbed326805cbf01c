# corner cases of the bank proof: each task removes the invariants, asserts that one case never
# happens and searches for the trace that breaks it
# Every search takes prompt l1s and lines of set 0 only. All but fill_error_with_waiter also
# take a prompt memory and clean fills, and all but retry_then_credit take no refusal. The bank
# proof allows each of these choices, so a trace is a run of the bank proof, and run_proof.sh
# passes a task only when its step lies within the depth of bank_prove.sby, which is unbounded.
# the fill error needs a late fill, so that a second read can queue behind the miss first
# the dirty victim and the dataless grant lie beyond step 31, so their searches run deeper
[tasks]
writeback_completion short
writeback_snoop_race short
dataless_grant
clean_unique_lost short
dirty_victim_writeback
fill_error_with_waiter short
retry_then_credit short

[options]
mode bmc
short: depth 32
dirty_victim_writeback: depth 40
dataless_grant: depth 48
expect fail

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -Werror=unconnected-input-port -f reach.f -f files.f svl2_fv_bank.sv --top svl2_fv_bank
prep -top svl2_fv_bank
chformal -remove -assert c:*_a
cutpoint w:u_bank.u_data.d2_scrub_q w:u_bank.u_data.d1_line
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/svl2_pkg.sv
../rtl/svl2_fifo.sv
../rtl/svl2_rr_arb.sv
../rtl/svl2_sram_1r1w.sv
../rtl/svl2_sram_sp.sv
../rtl/svl2_secded_enc.sv
../rtl/svl2_secded_dec.sv
../rtl/svl2_repl.sv
../rtl/svl2_tagpipe_decide.sv
../rtl/svl2_tagpipe_arb.sv
../rtl/svl2_tagpipe_admit.sv
../rtl/svl2_tagpipe_cmd.sv
../rtl/svl2_tagpipe_slots.sv
../rtl/svl2_tagpipe.sv
../rtl/svl2_wait_pool.sv
../rtl/svl2_mshr_pick.sv
../rtl/svl2_mshr_victim.sv
../rtl/svl2_mshr_free.sv
../rtl/svl2_mshr_line.sv
../rtl/svl2_mshr.sv
../rtl/svl2_snoop.sv
../rtl/svl2_data.sv
../rtl/svl2_credit.sv
../rtl/svl2_quota.sv
../rtl/svl2_bank.sv
svl2_fv_bank.sv

[file reach.f]
-D SVL2_FV_PROMPT
writeback_completion: -D SVL2_FV_REACH=0 -D SVL2_FV_SET0_LINES=1
writeback_snoop_race: -D SVL2_FV_REACH=1 -D SVL2_FV_SET0_LINES=1
dataless_grant: -D SVL2_FV_REACH=2 -D SVL2_FV_SET0_LINES=1
clean_unique_lost: -D SVL2_FV_REACH=3 -D SVL2_FV_SET0_LINES=1
dirty_victim_writeback: -D SVL2_FV_REACH=4 -D SVL2_FV_SET0_LINES=3
fill_error_with_waiter: -D SVL2_FV_REACH=5 -D SVL2_FV_SET0_LINES=1
retry_then_credit: -D SVL2_FV_REACH=6 -D SVL2_FV_SET0_LINES=2
~fill_error_with_waiter: -D SVL2_FV_PROMPT_MEMORY -D SVL2_FV_NO_FILL_ERROR
~retry_then_credit: -D SVL2_FV_NO_REFUSAL

[file files.f]
svl2_pkg.sv
svl2_fifo.sv
svl2_rr_arb.sv
svl2_sram_1r1w.sv
svl2_sram_sp.sv
svl2_secded_enc.sv
svl2_secded_dec.sv
svl2_repl.sv
svl2_tagpipe_decide.sv
svl2_tagpipe_arb.sv
svl2_tagpipe_admit.sv
svl2_tagpipe_cmd.sv
svl2_tagpipe_slots.sv
svl2_tagpipe.sv
svl2_wait_pool.sv
svl2_mshr_pick.sv
svl2_mshr_victim.sv
svl2_mshr_free.sv
svl2_mshr_line.sv
svl2_mshr.sv
svl2_snoop.sv
svl2_data.sv
svl2_credit.sv
svl2_quota.sv
svl2_bank.sv
