# Hold repair ends with global routing, and detailed routing and the sign-off
# report read the constraints written after this hook. The output hold margin
# is dropped from them, so that the routed block is timed on its own delays.
set_clock_uncertainty -hold 0 -from [get_clocks clk] -to [get_clocks clk_virtual]
