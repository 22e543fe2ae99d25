`verilator_config

// The kit's cell models are read only to check the ports of the clock gate
// cell, and their specify blocks and style are not ours to change.
lint_off -file "*platforms/asap7/verilog/stdcell/*"
lint_off -rule SPECIFYIGN

// The ASAP7 clock gate keeps the wrapper's module name so that it replaces
// the behavioral gate in synthesis, and it has no timescale because no RTL
// file has one.
lint_off -rule DECLFILENAME -file "*syn/tw_clock_gate_asap7.sv"
lint_off -rule TIMESCALEMOD -file "*syn/tw_clock_gate_asap7.sv"

// The shared packages hold the constants of every build and of the register
// header, so a smaller build leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/tw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/tw_reg_pkg.sv"

// make_hit_word drops the marker flag and the sequence number of the group
// word, which steer the merger and have no field in the hit word, the walk
// selection, which the merger sends beside the word, and the cluster size,
// which a hit does not have.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tw_pkg.sv" -match "*'hit'[69:61,4:0]*"

// make_cluster_word drops the same steering fields, the edge type, which
// only marks the group word as a cluster, and the walk selection, which a
// cluster does not take.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tw_pkg.sv" -match "*'cluster'[69:61,54:53,4:3]*"
