rtl/tw_pkg.sv
rtl/tw_reg_pkg.sv
rtl/tw_clock_gate.sv
rtl/tw_cfg_delay.sv
rtl/tw_sync.sv
rtl/tw_ram_1rw.sv
rtl/tw_ram_1r1w.sv
rtl/tw_coarse_timer.sv
rtl/tw_encoder_half.sv
rtl/tw_encoder.sv
rtl/tw_edge_assembler.sv
rtl/tw_chan_fifo.sv
rtl/tw_cluster_match.sv
rtl/tw_channel.sv
rtl/tw_power_ctrl.sv
rtl/tw_group_arbiter.sv
rtl/tw_lookup.sv
rtl/tw_item_cursor.sv
rtl/tw_group_buffer.sv
rtl/tw_cluster_accumulator.sv
rtl/tw_group.sv
rtl/tw_table_store.sv
rtl/tw_cd_engine.sv
rtl/tw_coinc.sv
rtl/tw_cluster_finder.sv
rtl/tw_trigger.sv
rtl/tw_frame_merger.sv
rtl/tw_loss_sum.sv
rtl/tw_walk.sv
rtl/tw_walk_busy.sv
rtl/tw_formatter.sv
rtl/tw_apb_regs.sv
rtl/tw_tdc.sv
