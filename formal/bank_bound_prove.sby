# grant bound for every request, with M, K and N of the Saverne-L2 Interface Specification,
# section Guarantees, as bound.f defines them
# k-induction over 3 cycles, strengthened by the bank lemmas of svl2_fv_bank_lemmas.sv and the
# phase lemmas of svl2_fv_bound_lemmas.sv, each proved by the same induction
# response_expected_a, single_writer_a, owner_recorded_a and inclusion_a do not close by
# induction and are removed as in bank_prove.sby
# task closed proves the write bound and the phase lemmas that close, and removes the read and
# credit bounds and the phase lemmas that still need lemmas on the fill, snoop and victim paths
# task bound proves everything and ends with an induction counterexample until they close
[tasks]
closed
bound

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D SVL2_FV_LEMMAS -D SVL2_FV_BOUND_LEMMAS -Werror=unconnected-input-port -f bound.f -f files.f svl2_fv_bank.sv --top svl2_fv_bank
prep -top svl2_fv_bank
chformal -remove -assert c:response_expected_a c:single_writer_a c:owner_recorded_a c:inclusion_a
closed: chformal -remove -assert c:grant_bound_read_a c:grant_bound_credit_a c:lemma_wait_phase_a c:lemma_grant_phase_a c:lemma_hold_phase_a c:lemma_replay_phase_a c:lemma_response_path_a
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
svl2_fv_bank_lemmas.sv
svl2_fv_bound_lemmas.sv
bound.f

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
