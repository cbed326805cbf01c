# svl2_tokens on CfgFull, the build of the shipped cpu build
[gold]
read_slang -D SYNTHESIS -G Cfg=svl2_pkg::CfgFull gold/rtl/svl2_pkg.sv gold/rtl/svl2_tokens.sv --top svl2_tokens
prep -top svl2_tokens

[gate]
read_slang -D SYNTHESIS -G Cfg=svl2_pkg::CfgFull gate/rtl/svl2_pkg.sv gate/rtl/svl2_tokens.sv --top svl2_tokens
prep -top svl2_tokens

[strategy sat]
use sat
depth 5
