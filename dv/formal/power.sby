[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang tw_pkg.sv tw_formal_clock_gate.sv tw_cfg_delay.sv tw_power_ctrl.sv tw_formal_power.sv --top tw_formal_power
prep -top tw_formal_power

[files]
src/tw_pkg.sv
src/tw_formal_clock_gate.sv
src/tw_cfg_delay.sv
src/tw_power_ctrl.sv
src/tw_formal_power.sv
