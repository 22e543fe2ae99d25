rtl/tw_pkg.sv
rtl/tw_clock_gate.sv
rtl/tw_ram_1r1w.sv
rtl/tw_item_cursor.sv
rtl/tw_group_buffer.sv
dv/models/fakeregfile_128x64.sv
dv/tb/group_buffer/tb_group_buffer.sv
