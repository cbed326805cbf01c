# rewrites the netlist as flat gates and flops from the Liberty cell functions, because
# Verilator takes hours to elaborate the platform's cell models; the macros stay instances

# the sequential library also holds clock gates without a function; no cell of the netlist
# may be one, which check -assert finds as an output without a driver
foreach library $::env(SVL2_LIBS) {
  if {[string match fake* [file tail $library]]} {
    yosys read_liberty -lib $library
  } elseif {[string match *SEQ* [file tail $library]]} {
    yosys read_liberty -ignore_miss_func $library
  } else {
    yosys read_liberty $library
  }
}

yosys read_verilog $::env(SVL2_NETLIST)
yosys hierarchy -check -top svl2_top
yosys flatten
yosys opt_clean -purge
yosys check -assert

# only gates, flops and the macros may be left
yosys select -assert-none t:* t:\$_* %d t:fake* %d
yosys select -assert-none t:\$_DLATCH* t:\$_SR_*
yosys stat
yosys write_verilog -noattr $::env(SVL2_GATES)
