[options]
mode prove
depth 3

[engines]
smtbmc boolector

[script]
read_slang tw_pkg.sv tw_formal_clock_gate.sv fakeram7_128x64.sv tw_ram_1rw.sv tw_table_store.sv tw_formal_table.sv --top tw_formal_table
prep -top tw_formal_table

[files]
src/tw_pkg.sv
src/tw_formal_clock_gate.sv
src/fakeram7_128x64.sv
src/tw_ram_1rw.sv
src/tw_table_store.sv
src/tw_formal_table.sv
