# CLOCK
# Times are in ps, the unit of the ASAP7 standard-cell libraries.
set clock_period 1739
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Setup uncertainty for jitter of the clock source and skew left by the tree.
set_clock_uncertainty -setup 40 [get_clocks i_clk]
set_clock_uncertainty -hold 10 [get_clocks i_clk]

# INPUTS
# The snapshot and the activity flag leave flops in the delay-line macro on
# i_clk, so the budget is its clock-to-output plus a route across the block.
set_input_delay -clock i_clk -max 350 [get_ports {i_tdl_snapshot* i_tdl_activity*}]
set_input_delay -clock i_clk -min 40 [get_ports {i_tdl_snapshot* i_tdl_activity*}]

# APB comes from registers in the host, with its interconnect before us.
set_input_delay -clock i_clk -max 700 [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]
set_input_delay -clock i_clk -min 40 [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]

# The sink may derive tready from its own FIFO state, so half a period.
set_input_delay -clock i_clk -max 870 [get_ports i_axis_tready]
set_input_delay -clock i_clk -min 40 [get_ports i_axis_tready]

# Reset leaves the reset synchronizer outside the block.
set_input_delay -clock i_clk -max 350 [get_ports i_rst_n]
set_input_delay -clock i_clk -min 40 [get_ports i_rst_n]

# Test mode is static in operation. It is budgeted like APB anyway so the
# gate enables stay timed.
set_input_delay -clock i_clk -max 700 [get_ports i_test_mode]
set_input_delay -clock i_clk -min 40 [get_ports i_test_mode]

# TRIGGER
# The trigger pulse is asynchronous, so its delays are 0 and the bound below
# times the route from the pin alone. The pin's only load is the first flop
# of its synchronizer.
set_input_delay -clock i_clk -max 0 [get_ports i_trigger]
set_input_delay -clock i_clk -min 0 [get_ports i_trigger]

# The stamp rule holds only while the pin reaches the synchronizer within a
# quarter period, so that route is bounded in place of a setup check.
set_max_delay 435 -ignore_clock_latency -from [get_ports i_trigger]

# A hold check against i_clk means nothing for an asynchronous pin.
set_false_path -hold -from [get_ports i_trigger]

# OUTPUTS
# A minimum output delay of 0 ps leaves the receiver's hold to its own input
# path, since every receiver sits on the same clock tree.
set_output_delay -clock i_clk -max 700 [get_ports {o_prdata* o_pready o_pslverr o_irq}]
set_output_delay -clock i_clk -min 0 [get_ports {o_prdata* o_pready o_pslverr o_irq}]

set_output_delay -clock i_clk -max 700 [get_ports {o_axis_tdata* o_axis_tvalid o_axis_tlast}]
set_output_delay -clock i_clk -min 0 [get_ports {o_axis_tdata* o_axis_tvalid o_axis_tlast}]

# Line enables reach the macro's delay-line drivers, which sample them on i_clk.
set_output_delay -clock i_clk -max 500 [get_ports {o_tdl_enable* o_tdl_half_res}]
set_output_delay -clock i_clk -min 0 [get_ports {o_tdl_enable* o_tdl_half_res}]

# The coincidence pulse goes to the board and is budgeted like the APB
# outputs, as in the layout constraints. The port is gated by i_rst_n, so it
# is reached from that input as well as from u_coinc.
set_output_delay -clock i_clk -max 700 [get_ports o_coinc]
set_output_delay -clock i_clk -min 0 [get_ports o_coinc]
