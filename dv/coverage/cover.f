dv/coverage/tw_cover_points.sv
dv/coverage/tw_cover_binds.sv
