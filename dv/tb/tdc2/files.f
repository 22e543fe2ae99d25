+incdir+dv/env
-f rtl/tw_tdc.f
dv/models/fakeram7_128x64.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x32.sv
dv/env/tw_apb_if.sv
dv/env/tw_axis_if.sv
dv/env/tw_tdc_harness.sv
dv/env/tw_env_pkg.sv
dv/env/tw_model_pkg.sv
dv/env/tw_top_pkg.sv
dv/env/tw_tdc_env.sv
dv/tb/tdc2/tb_tdc2.sv
-f dv/formal/checkers.f
-f dv/coverage/cover.f
