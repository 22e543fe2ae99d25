rtl/tw_pkg.sv
dv/models/fakeram7_128x64.sv
rtl/tw_clock_gate.sv
rtl/tw_ram_1rw.sv
rtl/tw_table_store.sv
rtl/tw_lookup.sv
dv/tb/table_store/tb_table_store.sv
dv/tb/table_store_one_group/tb_table_store_one_group.sv
