# OUTPUT HOLD MARGIN
# Hold is repaired on global route wires, where the clock tree reaches the
# registers behind the output ports up to 47 ps later at the fast corner than
# on the extracted layout. io_clk is ideal and does not move with it, so these
# paths alone are repaired against 50 ps more hold uncertainty than the
# constraints give. Paths between registers see both clocks move and keep
# the plain margin. output_hold_release.tcl takes the margin off again.
set_clock_uncertainty -hold 60 -from [get_clocks i_clk] -to [get_clocks io_clk]
