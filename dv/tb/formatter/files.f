rtl/tw_pkg.sv
rtl/tw_formatter.sv
dv/tb/formatter/tb_formatter.sv
