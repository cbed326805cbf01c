# mshr unit: free entries and counts, victim lock, write-back completions, waiter replay (unbounded)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -Werror=unconnected-input-port svl2_pkg.sv svl2_rr_arb.sv svl2_wait_pool.sv svl2_mshr_pick.sv svl2_mshr_victim.sv svl2_mshr_free.sv svl2_sram_1r1w.sv svl2_mshr_line.sv svl2_mshr.sv svl2_fv_mshr.sv --top svl2_fv_mshr
prep -top svl2_fv_mshr

[files]
../rtl/svl2_pkg.sv
../rtl/svl2_rr_arb.sv
../rtl/svl2_wait_pool.sv
../rtl/svl2_mshr_pick.sv
../rtl/svl2_mshr_victim.sv
../rtl/svl2_mshr_free.sv
../rtl/svl2_sram_1r1w.sv
../rtl/svl2_mshr_line.sv
../rtl/svl2_mshr.sv
svl2_fv_mshr.sv
