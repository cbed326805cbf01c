# core link: credit conservation per channel, credits respected, nothing lost or duplicated (unbounded)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -Werror=unconnected-input-port svl2_pkg.sv svl2_fifo.sv svl2_rr_arb.sv svl2_port_link_write.sv svl2_port_link_mux.sv svl2_port_link.sv svl2_fv_port_link.sv --top svl2_fv_port_link
prep -top svl2_fv_port_link

[files]
../rtl/svl2_pkg.sv
../rtl/svl2_fifo.sv
../rtl/svl2_rr_arb.sv
../rtl/svl2_port_link_write.sv
../rtl/svl2_port_link_mux.sv
../rtl/svl2_port_link.sv
svl2_fv_port_link.sv
