# elaboration check: no latch, combinational loop, undriven or multiply driven net
set file_list [lindex $argv 0]
yosys read_slang -DSYNTHESIS -f $file_list --top svl2_top
yosys hierarchy -check -top svl2_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys log "elab: no latches, check passed"
