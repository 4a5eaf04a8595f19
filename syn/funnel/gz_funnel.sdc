current_design gz_funnel

# CLOCK
# Times are in ps, the time unit of the ASAP7 libraries (3125 ps is 320 MHz).
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]

# CHIP CLOCK
# The block sits in a balanced chip clock tree, so the registers that send to
# its inputs and take its outputs are clocked as late as its own registers.
# The ports are therefore timed against a virtual clock of the same period
# whose source latency is the insertion delay of the block's own tree, 360 ps
# at the slow corner (341 to 371 ps by the clock tree report of the first
# layout). The latency is given as source latency because a virtual clock has
# no network of its own. Until the tree is built the same figure stands in as
# the ideal latency of clk.
set insertion_delay 360
create_clock -name clk_virtual -period $clk_period
set_clock_latency -source $insertion_delay [get_clocks clk_virtual]
set_clock_latency $insertion_delay [get_clocks clk]

# The outputs need hold buffers at the fast corner, where the tree inserts
# less than the virtual clock's latency. In the first layout routing left
# prdata_o 0.2 ps of hold slack at BC. The outputs therefore carry a hold
# margin of 40 ps for the repair, which the layout drops after global routing,
# as for the monitors.
set_clock_uncertainty -hold 40 -from [get_clocks clk] -to [get_clocks clk_virtual]

# PORT BUDGETS
# The logic outside the block takes a fifth of the period on each side.
set in_max [expr {0.2 * $clk_period}]
set in_min 50
set out_max [expr {0.2 * $clk_period}]
set out_min 0

set_input_delay -max $in_max -clock clk_virtual [all_inputs -no_clocks]
set_output_delay -max $out_max -clock clk_virtual [all_outputs]
set_output_delay -min $out_min -clock clk_virtual [all_outputs]

# INPUT HOLD
# At the fast corner the tree inserts far less than 360 ps, and a sending
# register in the chip is clocked as early as the block's own. Input hold is
# therefore launched from clk as it arrives at the second flop of the reset
# synchronizer, so that each corner times it on that corner's tree. Until the
# tree is built the pin takes the ideal latency above. The delay is added
# because on another clock it would replace the maximum input delay.
set hold_launch_pin [get_pins -hierarchical {u_rst_sync.sync_q?1?$_DFF_PN0_/CLK}]
set_input_delay -min $in_min -clock clk -reference_pin $hold_launch_pin \
  -add_delay [all_inputs -no_clocks]

# RESET
# rst_ni reaches only the asynchronous clears of the reset synchronizer.
set_false_path -from [get_ports rst_ni]
