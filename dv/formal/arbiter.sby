[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang tw_pkg.sv tw_group_arbiter.sv tw_formal_arbiter.sv --top tw_formal_arbiter
prep -top tw_formal_arbiter

[files]
src/tw_pkg.sv
src/tw_group_arbiter.sv
src/tw_formal_arbiter.sv
