current_design gz_lat

# CLOCK
# Times are in ps, the time unit of the ASAP7 libraries (3125 ps is 320 MHz).
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]

# CHIP CLOCK
# The block sits in a balanced chip clock tree, so the registers that send to
# its inputs and take its outputs are clocked as late as its own registers.
# The ports are therefore timed against a virtual clock of the same period
# whose source latency is the insertion delay of the block's own tree, 460 ps
# at the slow corner (448 to 468 ps by the clock tree report of the first
# layout). The tree moves with the macro placement, and later layouts built it
# at 395 to 466 ps. The latency is given as source latency because a virtual
# clock has no network of its own. Until the tree is built the same figure
# stands in as the ideal latency of clk.
set insertion_delay 460
create_clock -name clk_virtual -period $clk_period
set_clock_latency -source $insertion_delay [get_clocks clk_virtual]
set_clock_latency $insertion_delay [get_clocks clk]

# At the fast corner the tree inserts far less, and a sending register in the
# chip is clocked as early as the block's own. The early latency of the virtual
# clock is therefore a fast-corner figure, 90 ps, below the routed tree's
# earliest sink at BC (104.4 ps at a register-file macro's read clock and
# 224.8 ps at the first register, in the layout with this figure). paddr_i
# reaches the macros' read address directly, so their clock pins count. The
# early latency launches input hold and is also the capture edge of output
# setup, while input setup and output hold keep 460 ps. The constraints serve
# both corners, so at WC these two checks are pessimistic by the difference,
# and inputs draw hold buffers there. Hold from an input straight to an
# output carries the same pessimism at both corners.
set insertion_delay_fast 90
set_clock_latency -source -min -early $insertion_delay_fast [get_clocks clk_virtual]

# The outputs need hold buffers at the fast corner, where the tree inserts
# less than the virtual clock's latency, and routing took 5 to 26 ps of the
# hold slack that the repair left them. The outputs therefore carry a hold
# margin of 40 ps for the repair, which the layout drops after global routing,
# as for gz_ela.
set_clock_uncertainty -hold 40 -from [get_clocks clk] -to [get_clocks clk_virtual]

# PORT BUDGETS
# The logic outside the block takes a fifth of the period on each side.
# The minimum input delay stands for the clock-to-output time of the sending
# register, and the minimum output delay for a receiving register without hold
# margin.
set in_max [expr {0.2 * $clk_period}]
set in_min 50
set out_max [expr {0.2 * $clk_period}]
set out_min 0

set_input_delay -max $in_max -clock clk_virtual [all_inputs -no_clocks]
set_input_delay -min $in_min -clock clk_virtual [all_inputs -no_clocks]
set_output_delay -max $out_max -clock clk_virtual [all_outputs]
set_output_delay -min $out_min -clock clk_virtual [all_outputs]

# RESET
# rst_ni reaches only the asynchronous clears of the two-flop reset
# synchronizer, so no timing from the port is meaningful. Its input delay above
# only keeps the port constrained. The synchronized reset is timed as usual,
# including recovery and removal at its registers.
set_false_path -from [get_ports rst_ni]
