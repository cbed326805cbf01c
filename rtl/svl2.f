rtl/svl2_pkg.sv
rtl/svl2_fifo.sv
rtl/svl2_rr_arb.sv
rtl/svl2_sram_sp.sv
rtl/svl2_sram_1r1w.sv
rtl/svl2_secded_enc.sv
rtl/svl2_secded_dec.sv
rtl/svl2_repl.sv
rtl/svl2_tagpipe.sv
rtl/svl2_mshr.sv
rtl/svl2_snoop.sv
rtl/svl2_data.sv
rtl/svl2_bank.sv
rtl/svl2_port.sv
rtl/svl2_mem.sv
rtl/svl2_csr.sv
rtl/svl2_top.sv
