[options]
mode prove
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang tw_pkg.sv tw_formal_clock_gate.sv tw_ram_1rw.sv tw_walk.sv tw_formal_walk.sv --top tw_formal_walk
prep -top tw_formal_walk

[files]
src/tw_pkg.sv
src/tw_formal_clock_gate.sv
src/tw_ram_1rw.sv
src/tw_walk.sv
src/tw_formal_walk.sv
