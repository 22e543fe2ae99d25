dv/formal/tw_fifo_checker.sv
dv/formal/tw_stamp_order_checker.sv
dv/formal/tw_stamp_order_bind.sv
dv/formal/tw_arbiter_checker.sv
dv/formal/tw_table_checker.sv
dv/formal/tw_table_order_checker.sv
dv/formal/tw_event_checker.sv
dv/formal/tw_power_checker.sv
dv/formal/tw_frames_checker.sv
dv/formal/tw_events_checker.sv
dv/formal/tw_cluster_checker.sv
dv/formal/tw_checker_binds.sv
dv/formal/tw_coinc_checker.sv
dv/formal/tw_walk_bank_checker.sv
