# Tool commands of the flow. Targets that name a tool live here.

include syn/builds.mk

FLOW_DIR := $(BUILD)/flow
FLOW_LOGS := $(FLOW_DIR)/logs
NPROC := $(shell nproc)
CHECK := tools/check.sh
KIT_SEQ_MODEL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v

.PHONY: ci lint elab synth mutants mutants-draw

# The checks of lint and elab and the proofs are independent and short, so
# they run JOBS at a time. A proof may run two solvers at once, which then
# share a core. test, coverage and mutants follow one after the other and
# share the cores inside each step.
CI_JOBS := $(or $(JOBS),$(NPROC))

ci:
	@$(MAKE) --no-print-directory -k -j$(CI_JOBS) -O lint elab formal; first=$$?; \
		$(MAKE) --no-print-directory -k test coverage mutants; second=$$?; \
		[ $$first -eq 0 ] && [ $$second -eq 0 ]

# LINT
LINT_CHECKS := $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build)) \
	lint-verilator-clock-gate lint-slang-clock-gate

lint: $(LINT_CHECKS)

lint-verilator-%:
	@$(CHECK) lint.verilator.$* $(FLOW_LOGS) \
		verilator --lint-only -Wall syn/lint.vlt -Irtl --top-module $(TOP) \
		$(addprefix -G,$(PARAMS_$*)) -f $(RTL_LIST) $(MACRO_MODELS)

lint-slang-%:
	@$(CHECK) lint.slang.$* $(FLOW_LOGS) \
		slang -Werror --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_LIST) \
		$(addprefix -v ,$(MACRO_MODELS))

# The ASAP7 gate is read with the kit's cell model so that its pins are
# checked. The slang run only parses it because the kit model is not
# SystemVerilog that slang accepts.
lint-verilator-clock-gate:
	@$(CHECK) lint.verilator.clock-gate $(FLOW_LOGS) \
		verilator --lint-only -Wall syn/lint.vlt --top-module tw_clock_gate \
		$(SYN_CLOCK_GATE) -v $(KIT_SEQ_MODEL)

lint-slang-clock-gate:
	@$(CHECK) lint.slang.clock-gate $(FLOW_LOGS) \
		slang -Werror --ignore-unknown-modules --top tw_clock_gate $(SYN_CLOCK_GATE)

# ELABORATION
# The behavioral clock gate is the one intended latch, so it stays a black
# box. The macro models are trusted and not judged.
elab:
	@$(CHECK) elab.full $(FLOW_LOGS) \
		gatesyn --run-record $(FLOW_DIR)/elab.run.json lint --top $(TOP) \
		--rules chip --no-latches --blackbox tw_clock_gate \
		--clock i_clk --reset i_rst_n $(addprefix --ours ,$(MACRO_MODELS)) \
		$(addprefix -G,$(PARAMS_full)) -f $(RTL_LIST)

# SYNTHESIS
# The file list swaps the behavioral clock gate for the ASAP7 one.
$(FLOW_DIR)/synth.f: $(RTL_LIST) syn/builds.mk
	@mkdir -p $(@D)
	sed 's|^rtl/tw_clock_gate\.sv$$|$(SYN_CLOCK_GATE)|' $< >$@

# Inputs whose route to their first flop has a maximum delay in the SDC
BOUNDED_INPUTS := i_trigger

SYNTH_WORDS = $(addprefix lib=,$(SLOW_LIBS) $(MACRO_LIBS)) \
	$(addprefix dont_use=,$(DONT_USE)) $(addprefix clock_gate=,$(CLOCK_GATE_CELL)) threads=$(NPROC) \
	$(addprefix bounded=,$(BOUNDED_INPUTS))

synth-%: $(FLOW_DIR)/synth.f
	@rm -rf $(FLOW_DIR)/synth-$*
	@mkdir -p $(FLOW_DIR)/synth-$*
	@$(CHECK) synth.$* $(FLOW_LOGS) \
		gatesyn --run-record $(FLOW_DIR)/synth-$*/run.json tools/synth.tcl $(TOP) \
		$(FLOW_DIR)/synth-$* syn/constraints.sdc $< $(SYNTH_WORDS) \
		$(addprefix param=,$(PARAMS_$*))
	@grep -h "FLOW-04[012]" $(FLOW_LOGS)/synth.$*.log || true
	@cat $(FLOW_DIR)/synth-$*/results.rpt

synth: synth-full

# POWER
# The eight-channel build is synthesized with every module kept. Each run
# simulates that netlist with the kit's cell models from an unknown state,
# dumps the activity of a window after warm-up, and the static timing tool
# turns the dump into power per unit.
POWER_DIR := $(FLOW_DIR)/power
POWER_RUNS := full half idle off tot walk cluster
POWER_NETLIST := $(POWER_DIR)/synth/$(TOP).v
# Units whose power each report splits into registers, clock gates, macros
# and logic
POWER_DETAIL := u_walk u_walk_busy u_regs u_merger u_formatter
POWER_SIM_FILES := +incdir+dv/env dv/env/tw_apb_if.sv dv/env/tw_axis_if.sv dv/env/tw_env_pkg.sv dv/env/tw_model_pkg.sv \
	$(MACRO_MODELS) $(addprefix -v ,$(CELL_MODELS)) $(POWER_NETLIST) dv/power/tb_power.sv

.PHONY: power
.SECONDARY: $(POWER_RUNS:%=$(POWER_DIR)/%.vcd)

$(POWER_NETLIST): $(FLOW_DIR)/synth.f
	@rm -rf $(POWER_DIR)/synth
	@mkdir -p $(POWER_DIR)/synth
	@$(CHECK) power.synth $(FLOW_LOGS) \
		gatesyn --run-record $(POWER_DIR)/synth/run.json tools/synth.tcl $(TOP) \
		$(POWER_DIR)/synth syn/constraints.sdc $< $(SYNTH_WORDS) \
		$(addprefix param=,$(PARAMS_layout)) keep=all

$(POWER_DIR)/%.vcd: $(POWER_NETLIST) dv/power/tb_power.sv
	@rm -f $@
	@$(CHECK) power.sim.$* $(FLOW_LOGS) \
		poppy sim -nospecify --timescale 1ps/1ps $(POWER_SIM_FILES) --top tb_power \
		+run=$* +vcd=$@
	@grep -q "TB PASS" $(FLOW_LOGS)/power.sim.$*.log \
		|| { echo "FAIL power.sim.$* (no TB PASS, see $(FLOW_LOGS)/power.sim.$*.log)"; exit 1; }

$(POWER_DIR)/%.rpt: $(POWER_DIR)/%.vcd syn/power.tcl
	@POWER_NETLIST=$(POWER_NETLIST) POWER_VCD=$< POWER_SCOPE=tb_power/dut \
		POWER_LIBS="$(TYPICAL_LIBS) $(MACRO_LIBS)" POWER_RUN=$* POWER_REPORT=$@ \
		POWER_DETAIL="$(POWER_DETAIL)" \
		$(CHECK) power.sta.$* $(FLOW_LOGS) sta -no_init -no_splash -exit syn/power.tcl

power: $(POWER_RUNS:%=$(POWER_DIR)/%.rpt)
	@cat $^
	@awk '$$1 == "run" { total[$$2] = $$4; cells[$$2] = $$7 } END { \
		printf "idle/full %.3f of the cells, %.3f with the macros (target 0.20)\n", \
			cells["idle"] / cells["full"], total["idle"] / total["full"]; \
		printf "half/full %.3f of the cells, %.3f with the macros (target 0.70)\n", \
			cells["half"] / cells["full"], total["half"] / total["full"]; \
		printf "walk/tot %.3f of the cells, %.3f with the macros (no target)\n", \
			cells["walk"] / cells["tot"], total["walk"] / total["tot"]; \
		print (cells["idle"] <= 0.20 * cells["full"] ? "PASS" : "FAIL") " power.idle"; \
		print (cells["half"] <= 0.70 * cells["full"] ? "PASS" : "FAIL") " power.half" }' $^

# TESTBENCH BUILD
# Compiles one testbench in both simulators without running it, so that a
# mutant that does not build is told apart from one that a test kills.
# A bench with a shared_build file is built as the bench that file names.
tb-build-%:
	@$(CHECK) tb-build.$*.poppy $(FLOW_LOGS) \
		poppy sim --lint-only -Irtl -f dv/tb/$(call tb_build,$*)/files.f --top tb_$(call tb_build,$*)
	@$(CHECK) tb-build.$*.verilator $(FLOW_LOGS) \
		verilator --lint-only --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		-Irtl -f dv/tb/$(call tb_build,$*)/files.f --top-module tb_$(call tb_build,$*)
tb_build = $(firstword $(shell cat dv/tb/$(1)/shared_build 2>/dev/null) $(1))

# MUTANTS
# The table must be committed as it stands before any run. Each row runs the
# one test it names, in the simulator of record only, JOBS rows at a time.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_DIR := $(BUILD)/mutants

mutants:
	@git ls-files --error-unmatch $(MUTANT_TABLE) >/dev/null 2>&1 && git diff --quiet HEAD -- $(MUTANT_TABLE) \
		|| { echo "FAIL mutants ($(MUTANT_TABLE) is not committed as it stands)"; exit 1; }
	@tools/run_mutants.sh $(MUTANT_TABLE) $(MUTANT_DIR) $(MUTANT_IDS)

mutants-draw:
	dv/mutants/draw_mutants.py $(MUTANT_TABLE)
include tools/pnr.mk
