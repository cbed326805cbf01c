# partition quotas: mshrs and reservations of a partition never above its ceiling (unbounded)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -Werror=unconnected-input-port svl2_pkg.sv svl2_quota.sv svl2_fv_quota.sv --top svl2_fv_quota
prep -top svl2_fv_quota

[files]
../rtl/svl2_pkg.sv
../rtl/svl2_quota.sv
svl2_fv_quota.sv
