dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x32.sv
rtl/tw_pkg.sv
rtl/tw_clock_gate.sv
rtl/tw_ram_1rw.sv
rtl/tw_walk.sv
rtl/tw_walk_busy.sv
dv/tb/walk/tw_walk_bench.sv
dv/tb/walk/tw_walk_busy_bench.sv
dv/tb/walk/tb_walk.sv
