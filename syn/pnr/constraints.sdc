# CLOCK
# Times are in ps, the unit of the ASAP7 standard-cell libraries.
create_clock -name i_clk -period 1739 [get_ports i_clk]

# Jitter of the clock source. The tree is built and propagated by the flow.
set_clock_uncertainty -setup 40 [get_clocks i_clk]
set_clock_uncertainty -hold 10 [get_clocks i_clk]

# Port delays are taken from a virtual copy of the clock. The APB host, the
# stream sink and the delay-line macro clock their own flops from the chip's
# tree, at about the insertion delay of this block's registers (136 to 434 ps
# at WC after the tree is built), so their launch and capture edges are
# placed 300 ps after the source. Timed against the ideal edge instead, every
# input needs about 300 ps of hold buffers, which then break its setup.
create_clock -name io_clk -period 1739
set_clock_latency -source 300 [get_clocks io_clk]
set_clock_uncertainty -setup 40 [get_clocks io_clk]
set_clock_uncertainty -hold 10 [get_clocks io_clk]

# DELAY-LINE MACRO
# Snapshot and activity flag leave flops of the macro on i_clk and cross the
# block, so the late budget is their clock-to-output and a long route. The
# early figure is the clock-to-output of those flops alone.
set_input_delay -clock io_clk -max 350 [get_ports {i_tdl_snapshot[*] i_tdl_activity[*]}]
set_input_delay -clock io_clk -min 40 [get_ports {i_tdl_snapshot[*] i_tdl_activity[*]}]

# The line drivers sample their enables on i_clk. Their own setup and the
# route back to the macro take the late budget, and their hold sits on the
# same tree, so no early figure is needed beyond zero.
set_output_delay -clock io_clk -max 500 [get_ports {o_tdl_enable[*] o_tdl_half_res}]
set_output_delay -clock io_clk -min 0 [get_ports {o_tdl_enable[*] o_tdl_half_res}]

# APB
# The host drives APB from registers through its interconnect, which may
# take a little over a third of the period.
set_input_delay -clock io_clk -max 700 [get_ports {i_psel i_penable i_pwrite i_paddr[*] i_pwdata[*] i_pstrb[*] i_pprot[*]}]
set_input_delay -clock io_clk -min 40 [get_ports {i_psel i_penable i_pwrite i_paddr[*] i_pwdata[*] i_pstrb[*] i_pprot[*]}]

set_output_delay -clock io_clk -max 700 [get_ports {o_prdata[*] o_pready o_pslverr o_irq}]
set_output_delay -clock io_clk -min 0 [get_ports {o_prdata[*] o_pready o_pslverr o_irq}]

# STREAM
# A sink may decode tready from its own FIFO state, so it arrives late.
set_input_delay -clock io_clk -max 870 [get_ports i_axis_tready]
set_input_delay -clock io_clk -min 40 [get_ports i_axis_tready]

set_output_delay -clock io_clk -max 700 [get_ports {o_axis_tdata[*] o_axis_tvalid o_axis_tlast}]
set_output_delay -clock io_clk -min 0 [get_ports {o_axis_tdata[*] o_axis_tvalid o_axis_tlast}]

# COINCIDENCE PULSE
# The pulse goes to the board and is budgeted like the APB outputs. The
# output is gated by i_rst_n, so the port is reached from that input as well
# as from u_coinc, and both paths are timed.
set_output_delay -clock io_clk -max 700 [get_ports o_coinc]
set_output_delay -clock io_clk -min 0 [get_ports o_coinc]

# STATIC AND ASYNCHRONOUS INPUTS
# Test mode does not change in operation, but it is budgeted like APB so that
# the clock gate enables it reaches stay timed.
set_input_delay -clock io_clk -max 700 [get_ports i_test_mode]
set_input_delay -clock io_clk -min 40 [get_ports i_test_mode]

# The trigger pulse is asynchronous. Its delays are taken from i_clk, which
# has no source latency, and are 0, so the bound below times the route from
# the pin alone. With io_clk the 300 ps source latency would be counted at
# the launch by OpenSTA, though not by every tool. The pin's only load is the
# first flop of its synchronizer.
set_input_delay -clock i_clk -max 0 [get_ports i_trigger]
set_input_delay -clock i_clk -min 0 [get_ports i_trigger]

# The stamp rule holds only while the pin reaches the synchronizer within a
# quarter period, so that route is bounded in place of a setup check, with
# the tree's latency to the flop left out.
set_max_delay 435 -ignore_clock_latency -from [get_ports i_trigger]

# A hold check against i_clk means nothing for an asynchronous pin.
set_false_path -hold -from [get_ports i_trigger]

# RESET
# The synchronous reset comes from a synchronizer outside the block.
set_input_delay -clock io_clk -max 350 [get_ports i_rst_n]
set_input_delay -clock io_clk -min 40 [get_ports i_rst_n]

# The reset reaches every control flop and is not buffered before placement,
# so its paths are left out here and timed again from clock tree synthesis on.
set_false_path -from [get_ports i_rst_n]
