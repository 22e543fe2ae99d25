[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang tw_pkg.sv tw_formal_clock_gate.sv tw_cfg_delay.sv tw_encoder_half.sv tw_encoder.sv tw_edge_assembler.sv tw_chan_fifo.sv tw_cluster_match.sv tw_channel.sv tw_power_ctrl.sv tw_group_arbiter.sv tw_lookup.sv tw_ram_1r1w.sv tw_item_cursor.sv tw_group_buffer.sv tw_cluster_finder.sv tw_cluster_accumulator.sv tw_group.sv tw_frame_merger.sv tw_formal_cluster.sv --top tw_formal_cluster
prep -top tw_formal_cluster
cutpoint w:u_group.g_channel*.u_channel.u_assembler.o_*
memory_map
opt_clean

[files]
src/tw_pkg.sv
src/tw_formal_clock_gate.sv
src/tw_cfg_delay.sv
src/tw_encoder_half.sv
src/tw_encoder.sv
src/tw_edge_assembler.sv
src/tw_chan_fifo.sv
src/tw_cluster_match.sv
src/tw_channel.sv
src/tw_power_ctrl.sv
src/tw_group_arbiter.sv
src/tw_lookup.sv
src/tw_ram_1r1w.sv
src/tw_item_cursor.sv
src/tw_group_buffer.sv
src/tw_cluster_finder.sv
src/tw_cluster_accumulator.sv
src/tw_group.sv
src/tw_frame_merger.sv
src/tw_formal_cluster.sv
