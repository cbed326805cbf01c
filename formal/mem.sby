# memory master: one write per line in flight, no read of a pending line, reads sent once
# unbounded proof by k-induction over 12 cycles
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -Werror=unconnected-input-port svl2_pkg.sv svl2_fifo.sv svl2_rr_arb.sv svl2_mem_rd.sv svl2_sram_1r1w.sv svl2_mem_wbuf_table.sv svl2_mem_wbuf_data.sv svl2_mem_wbuf.sv svl2_mem.sv svl2_fv_mem.sv --top svl2_fv_mem
prep -top svl2_fv_mem

[files]
../rtl/svl2_pkg.sv
../rtl/svl2_fifo.sv
../rtl/svl2_rr_arb.sv
../rtl/svl2_mem_rd.sv
../rtl/svl2_sram_1r1w.sv
../rtl/svl2_mem_wbuf_table.sv
../rtl/svl2_mem_wbuf_data.sv
../rtl/svl2_mem_wbuf.sv
../rtl/svl2_mem.sv
svl2_fv_mem.sv
