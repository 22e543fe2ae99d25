rtl/tw_pkg.sv
dv/models/fakeregfile_128x64.sv
rtl/tw_clock_gate.sv
rtl/tw_ram_1r1w.sv
rtl/tw_cd_engine.sv
dv/tb/cd_engine/tb_cd_engine.sv
dv/tb/cd_engine_two_channel/tb_cd_engine_two_channel.sv
