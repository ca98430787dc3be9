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
CI_TOOLS := $(SYNTH_TOOL) $(SIM_TOOL)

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
	python3 tools/run_verdict.py lint $(BUILD_DIR)/elab/$*.json $(BUILD_DIR)/elab/$*.log $$code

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

# Synthesis of each shipped build at the slow corner, outside CI. The
# standard cells come first and the macros last, since the first library sets
# the time unit. --stages keeps the inner stages that equivalence needs.
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(SYNTH_CELL_LIBS) $(addsuffix .lib,$(MACRO_CELLS)))
SYNTH_DIR = $(BUILD_DIR)/synth/$(1)$(if $(filter-out kp_top,$(TOP)),_$(TOP))$(UNIT_SUFFIX)
SYNTH_THREADS ?= $(shell nproc)
SYNTH_GOAL ?= balanced
SYNTH_EFFORT ?= 3
SYNTH_AIM ?= 0.9
SYNTH_SDC ?= syn/synth.sdc

# A unit takes the parameters with which the build instantiates it
# (syn/units.mk). UNIT_PARAMS sets others, or builds it at reduced size
# (TOP=kp_tree UNIT_PARAMS=NUM_SLOTS=16): synthesis, layout, the reference of
# equivalence and every folder of the run take them.
UNIT_PARAMS ?=
REFUSE_UNIT = @$(if $(call unit_refusal,$(1),$(TOP)),echo "$(call unit_refusal,$(1),$(TOP))"; exit 1,true)
UNIT_SUFFIX = $(subst $(eval) ,,$(foreach param,$(UNIT_PARAMS),_$(subst =,,$(param))))

# Units kept apart in synthesis of the whole block, so that cells and area are
# reported per unit. A unit synthesized alone (TOP=unit) keeps nothing.
SYNTH_UNITS.minimal := kp_channel kp_tree kp_rob kp_dma kp_csr kp_hist kp_rate
SYNTH_UNITS.full := $(SYNTH_UNITS.minimal) kp_coinc kp_wave
SYNTH_KEEP = $(if $(filter kp_top,$(TOP)),$(SYNTH_UNITS.$(1)))

.PHONY: synth $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%: check-lists
	$(call REFUSE_UNIT,$*)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@command -v $(SYNTH_TOOL) > /dev/null || { echo "$(SYNTH_TOOL) is not installed"; exit 1; }
	@rm -rf $(call SYNTH_DIR,$*) && mkdir -p $(call SYNTH_DIR,$*)
	@set +e; \
	DESIGN_NAME=$(TOP) $(SYNTH_TOOL) --run-record $(call SYNTH_DIR,$*)/run.json --top $(TOP) \
	    $(addprefix --lib ,$(SYNTH_LIBS)) --sdc $(SYNTH_SDC) --sdc-dir $(dir $(SYNTH_SDC)) --same-polarity \
	    --goal $(SYNTH_GOAL) --effort $(SYNTH_EFFORT) --figures 'aim $(SYNTH_AIM)' \
	    --threads $(SYNTH_THREADS) --stages $(call SYNTH_DIR,$*)/stages \
	    $(addprefix --keep ,$(call SYNTH_KEEP,$*)) \
	    --stat $(call SYNTH_DIR,$*)/cells.txt -o $(call SYNTH_DIR,$*)/$(TOP).v \
	    $(addprefix -G,$(call top_params,$*,$(TOP))) -f $(RTL_LIST.$*) > $(call SYNTH_DIR,$*)/synth.log 2>&1; \
	code=$$?; set -e; \
	python3 tools/run_verdict.py synthesis $(call SYNTH_DIR,$*)/run.json \
	    $(call SYNTH_DIR,$*)/synth.log $$code

# Port-to-port paths of a unit, outside CI: the router's timer lists them from
# the synthesized netlist, and syn/port_paths.tcl fails where a port on such a
# path is not in one of the classes that the constraints budget for it.
# Layout checks them first.
PORT_PATHS_FILE = $(call SYNTH_DIR,$(1))/port_paths.txt

define PORT_PATHS
	@DESIGN_NAME=$(TOP) KP_NETLIST=$(call SYNTH_DIR,$(1))/$(TOP).v KP_LIBS='$(SYNTH_LIBS)' \
	    $(ROUTER_TOOL) -no_init -exit syn/port_paths.tcl > $(call PORT_PATHS_FILE,$(1)) 2>&1; \
	code=$$?; grep '^$(TOP): ' $(call PORT_PATHS_FILE,$(1)) || tail -5 $(call PORT_PATHS_FILE,$(1)); exit $$code
endef

.PHONY: $(addprefix port-paths-,$(BUILDS))

$(addprefix port-paths-,$(BUILDS)): port-paths-%: synth-%
	@command -v $(ROUTER_TOOL) > /dev/null || { echo "$(ROUTER_TOOL) is not installed"; exit 1; }
	$(call PORT_PATHS,$*)

# Place and route under the stock OpenROAD flow with laypnr in place of
# openroad, from the synthesized netlist, outside CI. The flow's settings are
# in syn/config.mk. Each layout starts from a clean folder for its build and
# top, and syn/signoff_check.py judges the figures that the flow's final
# report hook wrote. pnr-BUILD with TOP=unit lays that unit out and then
# proves its routed netlist equal to the RTL and resets it from X.
PNR_DIR = $(BUILD_DIR)/pnr/$(1)/$(TOP)$(UNIT_SUFFIX)
PNR_CORES ?= $(shell nproc)
PNR_FLOW_DIR = $(call PNR_DIR,$(1))/$(2)/asap7/$(TOP)_$(1)/base

.PHONY: pnr $(addprefix pnr-,$(BUILDS)) $(addprefix layout-,$(BUILDS)) $(addprefix pnr-block-,$(BUILDS))

ifeq ($(TOP),kp_top)
$(addprefix layout-,$(BUILDS)): layout-%:
	@echo "the block is laid out unit by unit: run make pnr-$*, or make layout-$* TOP=unit"; exit 1
else
$(addprefix layout-,$(BUILDS)): layout-%: synth-%
	@command -v $(ROUTER_TOOL) > /dev/null || { echo "$(ROUTER_TOOL) is not installed"; exit 1; }
	$(call PORT_PATHS,$*)
	@rm -rf $(call PNR_DIR,$*) && mkdir -p $(call PNR_DIR,$*)
	@start=$$(date +%s); \
	$(MAKE) -C $(call PNR_DIR,$*) -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config.mk) KP_BUILD=$* KP_TOP=$(TOP) UNIT_PARAMS='$(UNIT_PARAMS)' \
	    NUM_CORES=$(PNR_CORES) \
	    OPENROAD_EXE=$$(command -v $(ROUTER_TOOL)) \
	    SYNTH_NETLIST_FILES=$(abspath $(call SYNTH_DIR,$*)/$(TOP).v) \
	    > $(call PNR_DIR,$*)/$(TOP).log 2>&1 || { tail -30 $(call PNR_DIR,$*)/$(TOP).log; exit 1; }; \
	elapsed=$$(( $$(date +%s) - start )); \
	KP_ODB=$(call PNR_FLOW_DIR,$*,results)/6_final.odb KP_OUT=$(call PNR_FLOW_DIR,$*,reports)/wiring.txt \
	    $(ROUTER_TOOL) -no_init -exit tools/wiring.tcl > $(call PNR_DIR,$*)/wiring.log 2>&1 \
	    || { tail -5 $(call PNR_DIR,$*)/wiring.log; exit 1; }; \
	python3 syn/signoff_check.py $(TOP) $$elapsed $(call PNR_FLOW_DIR,$*,reports)/signoff.txt \
	    $(call PNR_FLOW_DIR,$*,reports)/wiring.txt
endif

# The block (TOP=kp_top, the default) is laid out unit by unit. Each step is
# a make of its own, whose log and exit code go to build/pnr/BUILD/status:
# synthesis of the whole block, then every unit of LAYOUT_UNITS.BUILD
# (syn/units.mk) at its shipped parameters, then one top-level test and a
# reset from X on the whole block's synthesized netlist. A failing step stops
# no other, and the target fails at the end if any step failed or left no
# exit code. make -j2 runs two steps at once.
PNR_STATUS_DIR = $(BUILD_DIR)/pnr/$(1)/status
PNR_STEPS = synth $(LAYOUT_UNITS.$(1)) block
pnr_step_goal = $(if $(filter synth,$(2)),synth-$(1) TOP=kp_top,$(if $(filter block,$(2)),pnr-block-$(1),pnr-$(1) TOP=$(2)))

define PNR_STEP
.PHONY: pnr-step-$(1)-$(2)
pnr-step-$(1)-$(2): $(if $(filter block,$(2)),pnr-step-$(1)-synth)
	@echo "pnr-$(1): $(2) started at $$$$(date +%T)"
	@$$(MAKE) --no-print-directory $(call pnr_step_goal,$(1),$(2)) UNIT_PARAMS= \
	    > $(call PNR_STATUS_DIR,$(1))/$(2).log 2>&1; echo $$$$? > $(call PNR_STATUS_DIR,$(1))/$(2).code
	@grep -E '^\| $(2) \||: layout fails: |^(PASS|FAIL|KNOWN) |^synth: [0-9]+ cells' \
	    $(call PNR_STATUS_DIR,$(1))/$(2).log || true
	@echo "pnr-$(1): $(2) ended at $$$$(date +%T) with exit code $$$$(cat $(call PNR_STATUS_DIR,$(1))/$(2).code)"

endef

$(foreach build,$(BUILDS),$(foreach step,$(call PNR_STEPS,$(build)),$(eval $(call PNR_STEP,$(build),$(step)))))

# Units that kp_top instantiates
OPEN_PAREN := (
TOP_UNITS = $(shell sed -n 's/^ *\(kp_[a-z0-9_]*\) *\(\#\|[a-z_][a-z0-9_]* *[$(OPEN_PAREN)]\).*/\1/p' rtl/kp_top.v | sort -u)

# Settings of the flow that syn/config.mk gives, which make pnr takes from
# there alone
FLOW_SETTINGS = $(shell sed -n 's/^ *export \([A-Z_0-9]*\) .*/\1/p' syn/config.mk | sort -u)
FLOW_OVERRIDES = $(strip $(foreach name,$(FLOW_SETTINGS) KP_BUILD KP_TOP,$(if $(filter command line,$(origin $(name))),$(name))))

# Both builds run, whatever the first gives
pnr:
	@failed=; for build in $(BUILDS); do $(MAKE) --no-print-directory pnr-$$build || failed="$$failed $$build"; done; \
	test -z "$$failed" || { echo "pnr: failed in$$failed"; exit 1; }

ifeq ($(TOP),kp_top)
$(addprefix pnr-,$(BUILDS)): pnr-%: check-lists
	$(if $(UNIT_PARAMS),@echo "make pnr lays out every unit at its shipped parameters: UNIT_PARAMS takes TOP=unit"; exit 1)
	$(if $(FLOW_OVERRIDES),@echo "make pnr takes the flow settings from syn/config.mk alone and refuses them on the command line: $(FLOW_OVERRIDES)"; exit 1)
	$(if $(filter-out $(LAYOUT_UNITS.full),$(TOP_UNITS)),@echo "kp_top instantiates units that LAYOUT_UNITS.full leaves out: $(filter-out $(LAYOUT_UNITS.full),$(TOP_UNITS))"; exit 1)
	@rm -rf $(call PNR_STATUS_DIR,$*) && mkdir -p $(call PNR_STATUS_DIR,$*)
	@$(MAKE) --no-print-directory $(addprefix pnr-step-$*-,$(call PNR_STEPS,$*))
	@failed=0; for step in $(call PNR_STEPS,$*); do \
	  code=$$(cat $(call PNR_STATUS_DIR,$*)/$$step.code 2> /dev/null || echo missing); \
	  if [ "$$code" = 0 ]; then echo "PASS   pnr-$*: $$step"; \
	  else echo "FAIL   pnr-$*: $$step (exit code $$code), log in $(call PNR_STATUS_DIR,$*)/$$step.log"; \
	    failed=$$((failed + 1)); fi; \
	done; \
	echo "pnr-$*: $$failed of $(words $(call PNR_STEPS,$*)) steps failed"; test $$failed -eq 0
else
$(addprefix pnr-,$(BUILDS)): pnr-%: layout-%
	@code=0; \
	$(MAKE) --no-print-directory equiv-$* NETLIST=routed || code=1; \
	$(MAKE) --no-print-directory reset-x-$* NETLIST=routed || code=1; \
	exit $$code
endif

# The whole block's synthesized netlist, once synth-BUILD has written it
$(addprefix pnr-block-,$(BUILDS)): pnr-block-%:
	@code=0; \
	$(MAKE) --no-print-directory -o synth-$* reset-x-$* TOP=kp_top NETLIST=synth || code=1; \
	$(MAKE) --no-print-directory -o synth-$* gate-test-$* TOP=kp_top GATE_NETLIST=synth TEST= || code=1; \
	status=$$(cat $(BUILD_DIR)/gate/$*_kp_top_synth/$(GATE_DEFAULT.$*)/status 2> /dev/null); \
	test "$$status" = pass || { echo "pnr-block-$*: $(GATE_DEFAULT.$*) ended with '$$status', not pass"; code=1; }; \
	exit $$code

# Equivalence of a build or unit with its RTL, outside CI. NETLIST=routed
# (the default) takes the netlist of the last layout of TOP, and NETLIST=synth
# synthesizes again and takes that netlist. The checker refuses inputs in its
# working folder and paths through links, so the reference and the netlist are
# copied one folder below it. The macros are compared at their pins. Only
# exit code 0 passes; 2 is no answer. EQUIV_RESET names the reset,
# EQUIV_UNSET what the registers that it leaves unset may power up as, and
# EQUIV_GOLDEN_X=dont_care lets an x of the RTL stand for any value.
NETLIST ?= routed
NETLIST_FILE.routed = $(call PNR_FLOW_DIR,$(1),results)/6_final.v
NETLIST_FILE.synth = $(call SYNTH_DIR,$(1))/$(TOP).v
NETLIST_FILE = $(or $(NETLIST_FILE.$(NETLIST)),$(error NETLIST must be routed or synth))
NETLIST_PREREQ = $(if $(filter synth,$(NETLIST)),synth-%,check-lists)
NETLIST_HINT = $(if $(filter synth,$(NETLIST)),run make synth-$(1) TOP=$(TOP) first,$(if $(filter kp_top,$(TOP)),the block is laid out unit by unit and has no routed netlist of its own,run make layout-$(1) TOP=$(TOP) first))
EQUIV_DIR = $(BUILD_DIR)/equiv/$(1)_$(TOP)_$(NETLIST)$(UNIT_SUFFIX)
EQUIV_WALL ?= 3600
EQUIV_THREADS ?= 2
EQUIV_RESET ?= -
EQUIV_UNSET ?= -
EQUIV_GOLDEN_X ?= free

.PHONY: equiv $(addprefix equiv-,$(BUILDS))

equiv: $(addprefix equiv-,$(BUILDS))

$(addprefix equiv-,$(BUILDS)): equiv-%: $(NETLIST_PREREQ)
	$(call REFUSE_UNIT,$*)
	@command -v $(EQUIV_TOOL) > /dev/null || { echo "$(EQUIV_TOOL) is not installed"; exit 1; }
	@test -f $(call NETLIST_FILE,$*) || { echo "no $(NETLIST) netlist $(call NETLIST_FILE,$*): $(call NETLIST_HINT,$*)"; exit 1; }
	@test -d $(call SYNTH_DIR,$*)/stages || { echo "no synthesis stages in $(call SYNTH_DIR,$*)"; exit 1; }
	@rm -rf $(call EQUIV_DIR,$*) && mkdir -p $(call EQUIV_DIR,$*)/in
	$(SYNTH_TOOL) ref --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS)) \
	    --findings $(call EQUIV_DIR,$*)/in/findings.txt -o $(call EQUIV_DIR,$*)/in/ref.v \
	    $(addprefix -G,$(call top_params,$*,$(TOP))) -f $(RTL_LIST.$*)
	cp $(call NETLIST_FILE,$*) $(call EQUIV_DIR,$*)/in/net.v
	cp -r $(call SYNTH_DIR,$*)/stages $(call EQUIV_DIR,$*)/in/stages
	tools/equiv_job.sh $(TOP) $(EQUIV_WALL) $(EQUIV_THREADS) $(EQUIV_RESET) $(EQUIV_UNSET) $(EQUIV_GOLDEN_X) $(SYNTH_LIBS) > $(call EQUIV_DIR,$*)/job.yaml
	cd $(call EQUIV_DIR,$*) && $(EQUIV_TOOL) --config job.yaml

# Reset from unknown state on a netlist (NETLIST as for equivalence), outside
# CI: dv/gate/reset_bench.py writes a bench for TOP's ports, and the simulator
# runs it on the kit's cell models without timing. Every output must be known
# after reset, but for the data outputs listed in dv/gate/data_outputs.txt,
# whose qualifiers must be 0.
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
RESET_X_DIR = $(BUILD_DIR)/reset_x/$(1)_$(TOP)_$(NETLIST)$(UNIT_SUFFIX)

.PHONY: $(addprefix reset-x-,$(BUILDS))

$(addprefix reset-x-,$(BUILDS)): reset-x-%: $(NETLIST_PREREQ)
	$(call REFUSE_UNIT,$*)
	@command -v $(SIM_TOOL) > /dev/null || { echo "$(SIM_TOOL) is not installed"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(call NETLIST_FILE,$*) || { echo "no $(NETLIST) netlist $(call NETLIST_FILE,$*): $(call NETLIST_HINT,$*)"; exit 1; }
	@rm -rf $(call RESET_X_DIR,$*) && mkdir -p $(call RESET_X_DIR,$*)
	python3 dv/gate/reset_bench.py $(call NETLIST_FILE,$*) $(TOP) dv/gate/data_outputs.txt \
	    $(call RESET_X_DIR,$*)/kp_reset_x_tb.sv
	$(SIM_TOOL) sim -nospecify --top kp_reset_x_tb $(ASAP7_CELL_MODELS) $(MACRO_FILES) \
	    $(call RESET_X_DIR,$*)/kp_reset_x_tb.sv $(call NETLIST_FILE,$*)

# Registered tests on a netlist, outside CI. poppy verilate builds the test's
# own C++ testbench against the netlist (GATE_NETLIST: synth, the default, or
# routed), the kit's cell models and the macro models, without the bound
# checkers, which name RTL signals. TEST lists tests of one testbench and
# parameter set, and TEST=all takes every top-level test of the build. Each
# test runs from its own folder, as make test does, so the testbench finds
# its name there and starts from random state with the same plusargs.
GATE_NETLIST ?= synth
GATE_WALL_SCALE ?= 4
GATE_DIR = $(BUILD_DIR)/gate/$(1)_$(TOP)_$(GATE_NETLIST)
GATE_NETLIST_FILE = $(or $(NETLIST_FILE.$(GATE_NETLIST)),$(error GATE_NETLIST must be routed or synth))
GATE_PREREQ = $(if $(filter synth,$(GATE_NETLIST)),synth-%,check-lists)
GATE_DEFAULT.full := top_single_pulse
GATE_DEFAULT.minimal := top_single_pulse_min
GATE_ALL.full = $(foreach test,$(TOP_FULL),top_$(call top_test,$(test)))
GATE_ALL.minimal = $(foreach test,$(TOP_MINIMAL),top_$(call top_test,$(test))_min)
GATE_TESTS = $(if $(filter all,$(TEST)),$(GATE_ALL.$(1)),$(or $(TEST),$(GATE_DEFAULT.$(1))))
GATE_FIRST = $(firstword $(call GATE_TESTS,$(1)))
GATE_TIMER ?= /usr/bin/time

# A test is refused unless it is registered, its top is TOP, it shares the
# first test's testbench and parameters, and its parameters are those of TOP
# in the build (on kp_top exactly those).
gate_refusal = $(strip \
    $(if $($(2).top),,$(2) is not a registered test.) \
    $(if $(filter-out $(TOP),$($(2).top)),$(2) tests $($(2).top) rather than $(TOP).) \
    $(if $(filter-out $($(call GATE_FIRST,$(1)).tb),$($(2).tb))$(filter-out $($(2).tb),$($(call GATE_FIRST,$(1)).tb)),$(2) has another testbench than $(call GATE_FIRST,$(1)).) \
    $(if $(filter-out $($(call GATE_FIRST,$(1)).params),$($(2).params))$(filter-out $($(2).params),$($(call GATE_FIRST,$(1)).params)),$(2) has other parameters than $(call GATE_FIRST,$(1)).) \
    $(if $(filter kp_top,$(TOP)),$(if $(filter-out $(BUILD_PARAMS.$(1)),$($(2).params))$(filter-out $($(2).params),$(BUILD_PARAMS.$(1))),$(2) is not a test of the $(1) build.)) \
    $(if $(filter-out kp_top,$(TOP)),$(if $(filter-out $($(2).params),$(call top_params,$(1),$(TOP))),$(2) does not take the parameters of $(TOP) in the $(1) build.)))

GATE_REFUSALS = $(strip $(foreach test,$(call GATE_TESTS,$(1)),$(call gate_refusal,$(1),$(test))))

# A run argument that names the test's folder under make test names its
# folder here instead
gate_run_args = $(subst $(BUILD_DIR)/$(2),$(call GATE_DIR,$(1))/$(2),$(call test_run_args,$(2)))

define GATE_RUN
	@mkdir -p $(call GATE_DIR,$(1))/$(2) && rm -f $(call GATE_DIR,$(1))/$(2)/status
	@ln -sfn ../obj $(call GATE_DIR,$(1))/$(2)/obj
	@$(GATE_TIMER) -f '%e s, %M KB' -o $(call GATE_DIR,$(1))/$(2)/time mk/run_test.sh \
	    $$(( $(call test_wall,$(2)) * $(GATE_WALL_SCALE) )) $(call GATE_DIR,$(1))/$(2) \
	    $(call GATE_DIR,$(1))/$(2)/obj/Vdut $(call gate_run_args,$(1),$(2))
	@echo "gate-test $(2): $$(cat $(call GATE_DIR,$(1))/$(2)/status), $$(tail -n 1 $(call GATE_DIR,$(1))/$(2)/time)"
	@test ! -f $(BUILD_DIR)/$(2)/run.log || { sed 's|$(call GATE_DIR,$(1))/$(2)|$(BUILD_DIR)/$(2)|g' \
	    $(call GATE_DIR,$(1))/$(2)/run.log | cmp -s $(BUILD_DIR)/$(2)/run.log - && \
	    echo "gate-test $(2): same log as make test" || echo "gate-test $(2): log differs from $(BUILD_DIR)/$(2)/run.log"; }

endef

.PHONY: $(addprefix gate-test-,$(BUILDS)) $(addprefix gate-check-,$(BUILDS))

# Checked before synthesis, so that a refused test costs no netlist
$(addprefix gate-check-,$(BUILDS)): gate-check-%:
	@command -v $(SIM_TOOL) > /dev/null || { echo "$(SIM_TOOL) is not installed"; exit 1; }
	@test -x $(GATE_TIMER) || { echo "$(GATE_TIMER) is not installed"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(call GATE_TESTS,$*)" || { echo "no test to run"; exit 1; }
	$(if $(call GATE_REFUSALS,$*),@echo "gate-test: $(call GATE_REFUSALS,$*)"; exit 1)

$(addprefix gate-test-,$(BUILDS)): gate-test-%: gate-check-% $(GATE_PREREQ)
	@test -f $(call GATE_NETLIST_FILE,$*) || { echo "no $(GATE_NETLIST) netlist $(call GATE_NETLIST_FILE,$*)"; exit 1; }
	@rm -rf $(call GATE_DIR,$*) && mkdir -p $(call GATE_DIR,$*)
	@echo "gate-test: building $(call GATE_FIRST,$*) on $(call GATE_NETLIST_FILE,$*)"
	@$(GATE_TIMER) -f '%e s, %M KB' -o $(call GATE_DIR,$*)/build.time \
	    $(SIM_TOOL) verilate --build $(VERILATOR_TEST_FLAGS) -MAKEFLAGS "$(VERILATOR_MAKE_VARS)" \
	    --Mdir $(call GATE_DIR,$*)/obj --top-module $(TOP) \
	    -CFLAGS "-I$(abspath dv/common) $(addprefix -DTB_,$($(call GATE_FIRST,$*).params))" \
	    -f $(MACRO_LIST) $(ASAP7_CELL_MODELS) $(call GATE_NETLIST_FILE,$*) \
	    $(abspath $($(call GATE_FIRST,$*).tb)) > $(call GATE_DIR,$*)/build.log 2>&1 || \
	    { tail -n 20 $(call GATE_DIR,$*)/build.log; exit 1; }
	@test -x $(call GATE_DIR,$*)/obj/Vdut || { echo "no model in $(call GATE_DIR,$*)/obj"; exit 1; }
	@echo "gate-test: model built, $$(tail -n 1 $(call GATE_DIR,$*)/build.time)"
	@grep '^poppy: note' $(call GATE_DIR,$*)/build.log || true
	$(foreach test,$(call GATE_TESTS,$*),$(call GATE_RUN,$*,$(test)))
	@for test in $(call GATE_TESTS,$*); do grep "^$$test " $(KNOWN_ISSUES) || true; done > $(call GATE_DIR,$*)/known_issues.txt
	@mk/summary.sh $(call GATE_DIR,$*)/known_issues.txt $(call GATE_DIR,$*) $(call GATE_TESTS,$*)

# Timing margin of one module (TOP=unit), outside CI: a build for speed under
# the constraints of synthesis, so that the slack shows the depth of the logic rather
# than what the balanced build trades for area. Endpoints with less than
# MARGIN_PS to spare are listed in build/margin/TOP.txt.
MARGIN_PS ?= 200
MARGIN_DIR = $(BUILD_DIR)/margin

.PHONY: margin
margin: check-lists
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@command -v $(SYNTH_TOOL) > /dev/null || { echo "$(SYNTH_TOOL) is not installed"; exit 1; }
	@mkdir -p $(MARGIN_DIR)
	@rm -f $(MARGIN_DIR)/$(TOP).json $(MARGIN_DIR)/$(TOP).log $(MARGIN_DIR)/$(TOP).txt
	@set +e; \
	DESIGN_NAME=$(TOP) $(SYNTH_TOOL) --run-record $(MARGIN_DIR)/$(TOP).json tools/margin.tcl $(TOP) $(MARGIN_PS) $(SYNTH_SDC) \
	    $(SYNTH_LIBS) +incdir+rtl $$(mk/list_files.sh $(RTL_LIST.full)) > $(MARGIN_DIR)/$(TOP).out 2>&1; \
	code=$$?; set -e; \
	grep -E '^(worst slack|Endpoint |no path is found)' $(MARGIN_DIR)/$(TOP).out > $(MARGIN_DIR)/$(TOP).txt || true; \
	grep -v -E '^(worst slack|Endpoint |no path is found)' $(MARGIN_DIR)/$(TOP).out > $(MARGIN_DIR)/$(TOP).log || true; \
	python3 tools/run_verdict.py script $(MARGIN_DIR)/$(TOP).json $(MARGIN_DIR)/$(TOP).log $$code; \
	grep -q '^worst slack' $(MARGIN_DIR)/$(TOP).txt || { echo "margin: no worst slack in the report"; exit 1; }; \
	cat $(MARGIN_DIR)/$(TOP).txt; \
	echo "endpoints under $(MARGIN_PS) ps: $$(grep -c '^Endpoint ' $(MARGIN_DIR)/$(TOP).txt)"

# The concurrent twins of the formal properties, bound in and run under the
# team's simulator on existing tests. Outcomes go to build/sva/NAME/status.
SVA_DIR := $(BUILD_DIR)/sva
SVA_FILES := $(sort $(wildcard dv/formal/sva/*.sv))
SVA_TESTS := rob_burst rob_random tree_random tree_latency rate_pps_phase rate_narrow hist_rate \
    hist_saturate dma_error dma_disable

SVA_BUILD = $(SIM_TOOL) verilate --build $(VERILATOR_TEST_FLAGS) \
    -MAKEFLAGS "$(VERILATOR_MAKE_VARS)" --Mdir $(SVA_DIR)/$(1)/obj \
    $(call test_model_flags,$(1)) +incdir+dv/formal $(SVA_FILES)

$(foreach test,$(SVA_TESTS),$(eval $(call STATUS_RULES,$(test),$(SVA_DIR)/$(test),$(call SVA_BUILD,$(test)),sva-$(test))))

.PHONY: formal-sva
formal-sva: $(foreach test,$(SVA_TESTS),$(SVA_DIR)/$(test)/status)
	@command -v $(SIM_TOOL) > /dev/null || { echo "$(SIM_TOOL) is not installed"; exit 1; }
	@mk/summary.sh $(KNOWN_ISSUES) $(SVA_DIR) $(SVA_TESTS)
