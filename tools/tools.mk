# Commands and options of the team's tools: synthesis (gatesyn), the router
# (laypnr), the simulator (Poppy) and equivalence (eqcheck)

SYNTH_TOOL ?= gatesyn
ROUTER_TOOL ?= laypnr
SIM_TOOL ?= poppy
EQUIV_TOOL ?= eqcheck
TEAM_TOOLS := $(SYNTH_TOOL) $(ROUTER_TOOL) $(SIM_TOOL) $(EQUIV_TOOL)

MACRO_FILES = $(shell mk/list_files.sh $(MACRO_LIST))
MACRO_CELLS = $(filter-out kp_model_%,$(basename $(notdir $(MACRO_FILES))))

.PHONY: tools-check tools-versions elab $(addprefix elab-,$(BUILDS))

# The tools that CI runs; a missing one fails the run
CI_TOOLS := $(SYNTH_TOOL)

tools-check:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed"; exit 1; }; \
	done

tools-versions:
	@$(SYNTH_TOOL) --version
	@$(ROUTER_TOOL) -version
	@$(SIM_TOOL) --version
	@$(EQUIV_TOOL) --version

# Elaboration: the synthesis tool reads each shipped build and refuses latches,
# logic loops, and undriven or multiply driven nets. --portable extends the
# driver and loop checks to logic that no output reads. The macro models are
# trusted and kept as black boxes, as synthesis sees the macros.
ELAB_FLAGS = --rules chip --no-latches --portable \
    $(addprefix --ours ,$(MACRO_FILES)) $(addprefix --blackbox ,$(MACRO_CELLS))

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: check-lists
	@command -v $(SYNTH_TOOL) > /dev/null || { echo "$(SYNTH_TOOL) is not installed"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	@rm -f $(BUILD_DIR)/elab/$*.json $(BUILD_DIR)/elab/$*.log
	@set +e; \
	$(SYNTH_TOOL) --run-record $(BUILD_DIR)/elab/$*.json lint --top $(TOP) $(ELAB_FLAGS) \
	    $(addprefix -G,$(BUILD_PARAMS.$*)) -f $(RTL_LIST.$*) > $(BUILD_DIR)/elab/$*.log 2>&1; \
	code=$$?; set -e; \
	python3 tools/elab_verdict.py $(BUILD_DIR)/elab/$*.json $(BUILD_DIR)/elab/$*.log $$code

# Tests under the team's simulator: the same testbench and options as the
# Verilator build, through the simulator's Verilator-compatible front end.
# Outcomes go to build/sim/NAME/status, and sim sums up SIM_TESTS.
SIM_DIR := $(BUILD_DIR)/sim

SIM_BUILD = $(SIM_TOOL) verilate --build $(VERILATOR_TEST_FLAGS) \
    -MAKEFLAGS "$(VERILATOR_MAKE_VARS)" --Mdir $(SIM_DIR)/$(1)/obj \
    $(call test_model_flags,$(1))

$(foreach test,$(TESTS),$(eval $(call STATUS_RULES,$(test),$(SIM_DIR)/$(test),$(call SIM_BUILD,$(test)),sim-$(test))))

.PHONY: sim
sim: $(foreach test,$(SIM_TESTS),$(SIM_DIR)/$(test)/status)
	@mk/summary.sh $(KNOWN_ISSUES) $(SIM_DIR) $(SIM_TESTS)
