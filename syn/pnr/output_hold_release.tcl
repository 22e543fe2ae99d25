# OUTPUT HOLD MARGIN
# Repair is done, so the ports are timed against the constraints alone from
# here to the final report.
unset_clock_uncertainty -hold -from [get_clocks i_clk] -to [get_clocks io_clk]
