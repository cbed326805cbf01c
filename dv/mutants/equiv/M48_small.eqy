# svl2_tokens on CfgSmall, the build of the unit-credit small:0 run
[gold]
read_slang -D SYNTHESIS -G Cfg=svl2_pkg::CfgSmall gold/rtl/svl2_pkg.sv gold/rtl/svl2_tokens.sv --top svl2_tokens
prep -top svl2_tokens

[gate]
read_slang -D SYNTHESIS -G Cfg=svl2_pkg::CfgSmall gate/rtl/svl2_pkg.sv gate/rtl/svl2_tokens.sv --top svl2_tokens
prep -top svl2_tokens

[strategy sat]
use sat
depth 5
