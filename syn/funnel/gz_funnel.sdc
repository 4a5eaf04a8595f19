current_design gz_funnel

# CLOCK
# Times are in ps, the time unit of the ASAP7 libraries (3125 ps is 320 MHz).
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]

# CHIP CLOCK
# The ports are timed against a virtual clock whose source latency stands for
# the insertion delay of the block's own clock tree, as for the monitors. The
# funnel has not been laid out, so the figure is the monitors' smaller one
# until a layout of the funnel gives its own.
set insertion_delay 460
create_clock -name clk_virtual -period $clk_period
set_clock_latency -source $insertion_delay [get_clocks clk_virtual]
set_clock_latency $insertion_delay [get_clocks clk]

# PORT BUDGETS
# The logic outside the block takes a fifth of the period on each side.
set in_max [expr {0.2 * $clk_period}]
set in_min 50
set out_max [expr {0.2 * $clk_period}]
set out_min 0

set_input_delay -max $in_max -clock clk_virtual [all_inputs -no_clocks]
set_input_delay -min $in_min -clock clk_virtual [all_inputs -no_clocks]
set_output_delay -max $out_max -clock clk_virtual [all_outputs]
set_output_delay -min $out_min -clock clk_virtual [all_outputs]

# RESET
# rst_ni reaches only the asynchronous clears of the reset synchronizer.
set_false_path -from [get_ports rst_ni]
