# SHIPPED BUILDS
TOP := tw_tdc
RTL_LIST := rtl/tw_tdc.f
MACRO_MODELS := dv/models/fakeram7_128x64.sv dv/models/fakeregfile_128x64.sv \
	dv/models/fakeram7_2048x39.sv dv/models/fakeram7_256x32.sv
SYN_CLOCK_GATE := syn/tw_clock_gate_asap7.sv

BUILDS := full layout formal
PARAMS_full := NUM_CHANNELS=64 NUM_TAPS=384
PARAMS_layout := NUM_CHANNELS=8 NUM_TAPS=384
PARAMS_formal := NUM_CHANNELS=2 NUM_TAPS=16

# ASAP7 SLOW CORNER
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
# Macro libraries come last because they are in ns and the first file sets the
# time unit.
MACRO_LIBS := \
	$(ASAP7_LIB_DIR)/fakeram7_128x64.lib \
	$(ASAP7_LIB_DIR)/fakeregfile_128x64.lib \
	$(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
	$(ASAP7_LIB_DIR)/fakeram7_256x32.lib
# Fractional-drive cells are left out as the platform does. ICG stays usable
# because the clock gate wrapper instantiates it.
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*
# Register banks that load on an enable are clocked through this gate.
CLOCK_GATE_CELL := ICGx1_ASAP7_75t_R

# ASAP7 TYPICAL CORNER
# Power is read at the typical corner.
TYPICAL_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
