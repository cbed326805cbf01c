# corner cases of the bank proof: each task removes the invariants, asserts that one case never
# happens and searches for the trace that breaks it
# the search uses the prompt environment and narrows the l1s' lines to set 0, choices that the
# bank proof also makes, and run_proof.sh passes a task only when the step of its trace lies
# within the depth of bank.sby
[tasks]
writeback_completion
writeback_snoop_race
dataless_grant
clean_unique_lost
dirty_victim_writeback
fill_error_with_waiter
retry_then_credit

[options]
mode bmc
depth 40
expect fail

[engines]
abc bmc3

[script]
writeback_completion: read_slang -D SYNTHESIS -Werror=unconnected-input-port -D SVL2_FV_PROMPT -D SVL2_FV_SET0_LINES=1 -D SVL2_FV_REACH=0 -f files.f svl2_fv_bank.sv --top svl2_fv_bank
writeback_snoop_race: read_slang -D SYNTHESIS -Werror=unconnected-input-port -D SVL2_FV_PROMPT -D SVL2_FV_SET0_LINES=1 -D SVL2_FV_REACH=1 -f files.f svl2_fv_bank.sv --top svl2_fv_bank
dataless_grant: read_slang -D SYNTHESIS -Werror=unconnected-input-port -D SVL2_FV_PROMPT -D SVL2_FV_SET0_LINES=1 -D SVL2_FV_REACH=2 -f files.f svl2_fv_bank.sv --top svl2_fv_bank
clean_unique_lost: read_slang -D SYNTHESIS -Werror=unconnected-input-port -D SVL2_FV_PROMPT -D SVL2_FV_SET0_LINES=1 -D SVL2_FV_REACH=3 -f files.f svl2_fv_bank.sv --top svl2_fv_bank
dirty_victim_writeback: read_slang -D SYNTHESIS -Werror=unconnected-input-port -D SVL2_FV_PROMPT -D SVL2_FV_SET0_LINES=3 -D SVL2_FV_REACH=4 -f files.f svl2_fv_bank.sv --top svl2_fv_bank
fill_error_with_waiter: read_slang -D SYNTHESIS -Werror=unconnected-input-port -D SVL2_FV_PROMPT -D SVL2_FV_SET0_LINES=1 -D SVL2_FV_REACH=5 -f files.f svl2_fv_bank.sv --top svl2_fv_bank
retry_then_credit: read_slang -D SYNTHESIS -Werror=unconnected-input-port -D SVL2_FV_PROMPT -D SVL2_FV_SET0_LINES=2 -D SVL2_FV_REACH=6 -f files.f svl2_fv_bank.sv --top svl2_fv_bank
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
../rtl/svl2_mshr.sv
../rtl/svl2_snoop.sv
../rtl/svl2_data.sv
../rtl/svl2_credit.sv
../rtl/svl2_quota.sv
../rtl/svl2_bank.sv
svl2_fv_bank.sv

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
svl2_mshr.sv
svl2_snoop.sv
svl2_data.sv
svl2_credit.sv
svl2_quota.sv
svl2_bank.sv
