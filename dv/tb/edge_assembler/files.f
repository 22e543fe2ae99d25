rtl/tw_pkg.sv
rtl/tw_clock_gate.sv
rtl/tw_coarse_timer.sv
rtl/tw_edge_assembler.sv
dv/tb/edge_assembler/tb_edge_assembler.sv
dv/formal/tw_stamp_order_checker.sv
dv/formal/tw_stamp_order_bind.sv
