rtl/tw_pkg.sv
rtl/tw_clock_gate.sv
rtl/tw_cluster_finder.sv
dv/tb/cluster_finder/tb_cluster_finder.sv
dv/tb/cluster_finder_two/tb_cluster_finder_two.sv
