# LAYOUT
# The eight-channel netlist of synth-layout is placed and routed by laypnr
# under the stock flow, with the settings of syn/pnr. Everything the flow
# writes stays under PNR_DIR.
PNR_DIR := $(FLOW_DIR)/pnr
PNR_CORES ?= 4
PNR_NETLIST := $(FLOW_DIR)/synth-layout/$(TOP).v
PNR_NICKNAME := tw_tdc_layout
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_NICKNAME)/base
PNR_REPORTS := $(PNR_DIR)/reports/asap7/$(PNR_NICKNAME)/base
PNR_LOGS := $(PNR_DIR)/logs/asap7/$(PNR_NICKNAME)/base

PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(abspath $(PNR_DIR)) \
	DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES=$(PNR_CORES) \
	POST_FINAL_REPORT_TCL=$(abspath tools/pnr_report.tcl) \
	BOUNDED_INPUTS="$(BOUNDED_INPUTS)"

.PHONY: pnr pnr-route pnr-check eqcheck

pnr:
	@$(MAKE) --no-print-directory synth-layout NPROC=$(PNR_CORES)
	@$(MAKE) --no-print-directory pnr-route
	@status=0; \
		$(MAKE) --no-print-directory pnr-check || status=1; \
		$(MAKE) --no-print-directory eqcheck || status=1; \
		exit $$status

pnr-route:
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@$(CHECK) pnr.route $(FLOW_LOGS) $(PNR_FLOW) finish

pnr-check:
	@$(CHECK) pnr.check $(FLOW_LOGS) python3 tools/check_pnr.py $(PNR_REPORTS) $(PNR_LOGS) \
		$(BOUNDED_INPUTS); \
		status=$$?; grep -v "^  |" $(FLOW_LOGS)/pnr.check.log; exit $$status

# EQUIVALENCE
# eqcheck refuses inputs in its working folder and paths through links, so
# the reference, the netlist and the synthesis stages are copied one folder
# below it. Only exit 0 passes.
EQ_DIR := $(FLOW_DIR)/eqcheck
EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQ_WALL ?= 3600
EQ_COMMA := ,
EQ_SPACE := $() $()
EQ_LIBS := $(subst $(EQ_SPACE),$(EQ_COMMA)$(EQ_SPACE),$(strip $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),'$(lib)')))

eqcheck:
	@rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)/in
	@$(CHECK) eqcheck.ref $(FLOW_LOGS) \
		gatesyn ref --top $(TOP) $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
		$(addprefix -G,$(PARAMS_layout)) -o $(EQ_DIR)/in/ref.v \
		--findings $(EQ_DIR)/in/ref.findings -f $(FLOW_DIR)/synth.f
	@cp $(EQ_NETLIST) $(EQ_DIR)/in/netlist.v
	@cp -r $(FLOW_DIR)/synth-layout/stages $(EQ_DIR)/in/stages
	@printf '%s\n' \
		"input_paths:" \
		"  - ['in/ref.v', 'in/ref.v.boxes']" \
		"  - ['in/netlist.v', 'in/ref.v.boxes']" \
		"verilog_design1_top: '$(TOP)'" \
		"verilog_design2_top: '$(TOP)'" \
		"liberty_files: [$(EQ_LIBS)]" \
		"mode: replace" \
		"golden_x: free" \
		"coarse_cells: true" \
		"clock: ['i_clk']" \
		"hints: ['in/stages']" \
		"threads: $(PNR_CORES)" \
		"budget_wall_s: $(EQ_WALL)" \
		"report_json: report.json" \
		>$(EQ_DIR)/job.yaml
	@cd $(EQ_DIR) && $(abspath $(CHECK)) eqcheck $(abspath $(FLOW_LOGS)) eqcheck --config job.yaml

# GATE LEVEL
# Poppy runs the eight-channel netlist with the kit's cell models and
# -nospecify, from an unknown state. Each run must end with TB PASS. The
# synthesized netlist is the default, and GATE_NETLIST=$(PNR_RESULTS)/6_final.v
# runs the routed one, whose tap, fill and decap cells take the kit's empty
# models.
GATE_NETLIST ?= $(FLOW_DIR)/synth-layout/$(TOP).v
GATE_RUNS := reset traffic
GATE_CELL_MODELS := $(CELL_MODELS) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_FILES := +incdir+dv/env dv/env/tw_apb_if.sv dv/env/tw_axis_if.sv dv/env/tw_env_pkg.sv \
	dv/env/tw_model_pkg.sv $(MACRO_MODELS) $(addprefix -v ,$(GATE_CELL_MODELS)) $(GATE_NETLIST) \
	dv/gate/tb_gate.sv

.PHONY: gate
gate: $(GATE_RUNS:%=gate-%)

gate-%:
	@test -f $(GATE_NETLIST) || { echo "FAIL gate.$* ($(GATE_NETLIST) is missing, run make synth-layout)"; exit 1; }
	@$(CHECK) gate.$* $(FLOW_LOGS) \
		poppy sim -nospecify --timescale 1ps/1ps --threads 1 --seed 1 $(GATE_SIM_FILES) \
		--top tb_gate +RUN=$*
	@grep -q "TB PASS" $(FLOW_LOGS)/gate.$*.log \
		|| { echo "FAIL gate.$* (no TB PASS, see $(FLOW_LOGS)/gate.$*.log)"; exit 1; }
	@grep -h "^RESULT" $(FLOW_LOGS)/gate.$*.log || true
