# bank with abstract l1s and memory: single writer, inclusion, directory, one transaction per
# line, responses expected once, snoop after ack, mshr ceiling
# bounded proof from reset, with the invalidation walk in the first three cycles. Each further
# step about doubles the run time, which sets the depth. It stays out of the default list of
# make formal, because bank_prove.sby proves the same nine invariants unbounded.
# the data path is cut: no property reads data, and the data ram is assumed free of bit errors
[options]
mode bmc
depth 28

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -Werror=unconnected-input-port -f files.f svl2_fv_bank.sv --top svl2_fv_bank
prep -top svl2_fv_bank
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
