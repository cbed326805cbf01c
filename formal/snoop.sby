# snoop unit: grant ordering, grant table, one snoop per target, completions (unbounded)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -Werror=unconnected-input-port svl2_pkg.sv svl2_fifo.sv svl2_rr_arb.sv svl2_snoop.sv svl2_fv_snoop.sv --top svl2_fv_snoop
prep -top svl2_fv_snoop

[files]
../rtl/svl2_pkg.sv
../rtl/svl2_fifo.sv
../rtl/svl2_rr_arb.sv
../rtl/svl2_snoop.sv
svl2_fv_snoop.sv
