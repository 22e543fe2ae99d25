+incdir+dv/env
+incdir+dv/tb/tdc_coinc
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
dv/env/tw_power_pkg.sv
dv/env/tw_tdc_env.sv
dv/tb/tdc_trig/tdc_trig_tests.sv
dv/tb/tdc8/tdc8_tests.sv
dv/tb/tdc_regs/tdc_regs_tests.sv
dv/tb/tdc_cal/tdc_cal_tests.sv
dv/tb/tdc_power/tdc_power_tests.sv
dv/tb/tdc_coinc/tdc_coinc_tests.sv
dv/tb/tdc_walk/tdc_walk_tests.sv
dv/tb/tdc_cluster/tdc_cluster_tests.sv
dv/tb/tdc_trig/tb_tdc_trig.sv
-f dv/coverage/cover.f
-f dv/formal/checkers.f
