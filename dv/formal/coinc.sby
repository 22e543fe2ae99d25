[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang tw_pkg.sv tw_formal_clock_gate.sv tw_coinc.sv tw_formal_coinc.sv --top tw_formal_coinc
prep -top tw_formal_coinc

[files]
src/tw_pkg.sv
src/tw_formal_clock_gate.sv
src/tw_coinc.sv
src/tw_formal_coinc.sv
