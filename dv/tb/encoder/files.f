rtl/tw_pkg.sv
rtl/tw_clock_gate.sv
rtl/tw_cfg_delay.sv
rtl/tw_encoder_half.sv
rtl/tw_encoder.sv
dv/tb/encoder/tb_encoder_lane.sv
dv/tb/encoder/tb_encoder.sv
