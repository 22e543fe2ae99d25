dv/models/fakeram7_128x64.sv
dv/models/fakeregfile_128x64.sv
rtl/tw_clock_gate.sv
rtl/tw_ram_1rw.sv
rtl/tw_ram_1r1w.sv
dv/tb/ram/tb_ram.sv
