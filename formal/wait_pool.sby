# wait pool lists: order, no loss, no duplicate, free count (unbounded)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -Werror=unconnected-input-port svl2_pkg.sv svl2_wait_pool.sv svl2_fv_wait_pool.sv --top svl2_fv_wait_pool
prep -top svl2_fv_wait_pool

[files]
../rtl/svl2_pkg.sv
../rtl/svl2_wait_pool.sv
svl2_fv_wait_pool.sv
