[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang tw_pkg.sv tw_formal_clock_gate.sv tw_ram_1r1w.sv tw_cd_engine.sv tw_formal_order.sv --top tw_formal_order
prep -top tw_formal_order
flatten
cutpoint tw_formal_order/w:u_engine.ram_rdata
opt_clean

[files]
src/tw_pkg.sv
src/tw_formal_clock_gate.sv
src/tw_ram_1r1w.sv
src/tw_cd_engine.sv
src/tw_formal_order.sv
