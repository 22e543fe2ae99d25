[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang tw_pkg.sv tw_formal_clock_gate.sv tw_chan_fifo.sv tw_formal_fifo.sv --top tw_formal_fifo
prep -top tw_formal_fifo

[files]
src/tw_pkg.sv
src/tw_formal_clock_gate.sv
src/tw_chan_fifo.sv
src/tw_formal_fifo.sv
