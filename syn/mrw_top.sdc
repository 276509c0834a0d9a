# CLOCK
# Times are in ps and loads in fF, the units of the standard-cell Liberty.
set clk_period 1875.0

create_clock -name clk -period $clk_period [get_ports clk]

# The port budgets below sit on a virtual copy of clk with no latency, so on both
# sides of every port they count from the ideal clock edge, not from the clock at
# the registers. Once the clock tree is built, input paths gain its insertion delay
# for setup and lose it for hold, and output paths do the opposite.
create_clock -name clk_io -period $clk_period

# Margin for the clock tree and what placement adds beyond the estimate.
set_clock_uncertainty -setup 50.0 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20.0 [get_clocks {clk clk_io}]

# BUDGETS
# An input settles at most 30% of the period after the clock edge and changes no
# earlier than 5% after it. An output must settle 30% of the period before the next
# edge and hold 5% of the period past it for the receiver's hold time.
set in_max [expr {0.30 * $clk_period}]
set in_min [expr {0.05 * $clk_period}]
set out_max [expr {0.30 * $clk_period}]
set out_min [expr {-0.05 * $clk_period}]

# INPUTS
# APB, DFI, the command ports and the gate samples all share one budget.
set_input_delay -clock clk_io -max $in_max [all_inputs -no_clocks]
set_input_delay -clock clk_io -min $in_min [all_inputs -no_clocks]

# RESET
# The reset port only reaches the asynchronous clears of the two synchronizer
# flops, and its release is resynchronized there, so no path from it is timed.
# The synchronized reset is a register output and keeps its recovery checks.
# A unit laid out on its own has no synchronizer and takes the synchronized
# reset on its rst_n port, so there the port keeps its delays and the recovery
# and removal checks of the unit's registers are timed from it.
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# OUTPUTS
set_output_delay -clock clk_io -max $out_max [all_outputs]
set_output_delay -clock clk_io -min $out_min [all_outputs]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
