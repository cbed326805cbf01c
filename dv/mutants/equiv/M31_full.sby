# svl2_cmo_seq on CfgFull, the shipped cpu build
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G Cfg=svl2_pkg::CfgFull gold/rtl/svl2_pkg.sv gold/rtl/svl2_fifo.sv gold/rtl/svl2_cmo_seq.sv --top svl2_cmo_seq
prep -top svl2_cmo_seq
rename svl2_cmo_seq gold
design -stash gold
read_slang -D SYNTHESIS -G Cfg=svl2_pkg::CfgFull gate/rtl/svl2_pkg.sv gate/rtl/svl2_fifo.sv gate/rtl/svl2_cmo_seq.sv --top svl2_cmo_seq
prep -top svl2_cmo_seq
rename svl2_cmo_seq gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
opt_merge -share_all
opt_clean
sim -clock in_clk_i -resetn in_rst_ni -rstlen 1 -n 1 -zinit -w miter

[files]
gold/rtl/svl2_pkg.sv gold/rtl/svl2_pkg.sv
gold/rtl/svl2_cmo_seq.sv gold/rtl/svl2_cmo_seq.sv
gold/rtl/svl2_fifo.sv gold/rtl/svl2_fifo.sv
gate/rtl/svl2_pkg.sv gate/rtl/svl2_pkg.sv
gate/rtl/svl2_cmo_seq.sv gate/rtl/svl2_cmo_seq.sv
gate/rtl/svl2_fifo.sv gate/rtl/svl2_fifo.sv
