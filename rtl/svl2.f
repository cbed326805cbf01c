rtl/svl2_pkg.sv
rtl/svl2_io_pkg.sv
rtl/svl2_bank.sv
rtl/svl2_cmo_seq.sv
rtl/svl2_credit.sv
rtl/svl2_csr.sv
rtl/svl2_data.sv
rtl/svl2_fifo.sv
rtl/svl2_io_bridge.sv
rtl/svl2_io_read.sv
rtl/svl2_io_write.sv
rtl/svl2_mem.sv
rtl/svl2_mem_rd.sv
rtl/svl2_mem_wbuf_table.sv
rtl/svl2_mem_wbuf_data.sv
rtl/svl2_mem_wbuf.sv
rtl/svl2_mshr_pick.sv
rtl/svl2_mshr_victim.sv
rtl/svl2_mshr_free.sv
rtl/svl2_mshr_line.sv
rtl/svl2_mshr.sv
rtl/svl2_port_fwd.sv
rtl/svl2_port.sv
rtl/svl2_port_bank_arb.sv
rtl/svl2_port_link_write.sv
rtl/svl2_port_link_mux.sv
rtl/svl2_port_link.sv
rtl/svl2_quota.sv
rtl/svl2_repl.sv
rtl/svl2_rr_arb.sv
rtl/svl2_secded_dec.sv
rtl/svl2_secded_enc.sv
rtl/svl2_snoop.sv
rtl/svl2_sram_1r1w.sv
rtl/svl2_sram_sp.sv
rtl/svl2_tagpipe_arb.sv
rtl/svl2_tagpipe_admit.sv
rtl/svl2_tagpipe_cmd.sv
rtl/svl2_tagpipe_slots.sv
rtl/svl2_tagpipe.sv
rtl/svl2_tagpipe_decide.sv
rtl/svl2_tokens.sv
rtl/svl2_top.sv
rtl/svl2_wait_pool.sv
