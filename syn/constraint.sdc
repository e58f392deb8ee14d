# CLOCK
# Times are in ps, the ASAP7 library unit.
set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk_i]

# PORT BUDGETS
# Neighbors are registered in the same clock domain. The maximum delays leave 20% of the
# period outside the block. The minimum input delay is a neighbor's fastest clock-to-output,
# and the negative minimum output delay is a neighbor's hold time.
set input_delay_max [expr {0.20 * $clk_period}]
set input_delay_min 40
set output_delay_max [expr {0.20 * $clk_period}]
set output_delay_min -20

# RESET
# rst_ni is timed like a data input, so recovery and removal are checked on every reset pin.
# A unit sees the output of the top-level reset synchronizer here. At the top, rst_ni reaches
# only the synchronizer's two flops, whose check is met with margin and needs no exception.
set inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# UNIT BUDGETS
# Ports that reach another unit without a register in between get the delays of the other
# side instead of the 20% budget.
if {[info exists ::env(SYN_PORT_SDC)] && $::env(SYN_PORT_SDC) ne ""} {
  source $::env(SYN_PORT_SDC)
}
