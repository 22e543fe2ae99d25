rtl/tw_clock_gate.sv
dv/tb/clock_gate/tb_clock_gate.sv
