rtl/tw_pkg.sv
rtl/tw_reg_pkg.sv
dv/tb/reg_header/tb_reg_header.sv
dv/tb/reg_header/tw_reg_header.c
