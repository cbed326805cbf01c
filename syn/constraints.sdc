set clock_period 3000

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set_clock_uncertainty -hold 10 [get_clocks clk_i]

# ports
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# every port meets a flop of clk_i on the other side, whose logic takes a third of the cycle
set io_max_delay [expr {$clock_period / 3}]
set input_min_delay 100
set output_min_delay 0

# Port delays are taken from the clock pin of one flop of the unit, not from the ideal clock.
# In the block the flops on the other side of a port hang off the same balanced tree as the
# unit's own, so once clocks are propagated they see about the unit's own insertion delay, at
# each corner; against the ideal clock an input would look early by that delay.
set reference_pin [lindex [all_registers -clock_pins] 0]

set_input_delay -clock clk_i -reference_pin $reference_pin -max $io_max_delay $data_inputs
set_input_delay -clock clk_i -reference_pin $reference_pin -min $input_min_delay $data_inputs
set_output_delay -clock clk_i -reference_pin $reference_pin -max $io_max_delay $data_outputs
set_output_delay -clock clk_i -reference_pin $reference_pin -min $output_min_delay $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# rst_ni is deasserted synchronously to clk_i outside the block, so from placement on it is
# timed as data like every other input. Before placement its net is one unbuffered net to
# every control flop, and its delay would hide the data paths, so a netlist timed before
# placement sets SVL2_UNPLACED and times data pins only.
if {[info exists ::env(SVL2_UNPLACED)] && $::env(SVL2_UNPLACED)} {
  set_false_path -from [get_ports rst_ni]
}
