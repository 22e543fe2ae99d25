[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang tw_pkg.sv tw_reg_pkg.sv tw_formal_clock_gate.sv tw_ram_1rw.sv tw_apb_regs.sv tw_walk_busy.sv tw_walk.sv tw_formal_walk_bank.sv --top tw_formal_walk_bank
prep -top tw_formal_walk_bank

[files]
src/tw_pkg.sv
src/tw_reg_pkg.sv
src/tw_formal_clock_gate.sv
src/tw_ram_1rw.sv
src/tw_apb_regs.sv
src/tw_walk_busy.sv
src/tw_walk.sv
src/tw_formal_walk_bank.sv
