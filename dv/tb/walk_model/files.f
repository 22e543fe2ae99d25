+incdir+dv/env
dv/env/tw_apb_if.sv
dv/env/tw_axis_if.sv
dv/env/tw_env_pkg.sv
dv/env/tw_model_pkg.sv
dv/env/tw_top_pkg.sv
dv/tb/walk_model/tb_walk_model.sv
