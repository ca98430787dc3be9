# Lint of the shipped builds, with the RTL, macro models and bound checkers

VERIBLE_LINT ?= verible-verilog-lint
SLANG ?= slang
VERILATOR_LINT_WAIVERS := lint/verilator.vlt
SLANG_FLAGS := lint/slang.f
VERIBLE_RULES := lint/verible.rules
LINT_SOURCES = -f $(RTL_LIST.$(1)) -f $(MACRO_LIST) $(CHECKERS)

.PHONY: lint check-lists lint-verible \
    $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint: check-lists $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) \
    lint-verible

# Every file that a list names must exist
check-lists:
	@mk/list_files.sh $(DESIGN_LIST) $(MACRO_LIST) $(foreach build,$(BUILDS),$(RTL_LIST.$(build))) > /dev/null

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%: check-lists
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) \
	    $(addprefix -G,$(BUILD_PARAMS.$*)) $(VERILATOR_LINT_WAIVERS) $(call LINT_SOURCES,$*)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%: check-lists
	$(SLANG) --quiet --top $(TOP) $(addprefix -G ,$(BUILD_PARAMS.$*)) -f $(SLANG_FLAGS) \
	    $(call LINT_SOURCES,$*)

lint-verible: check-lists
	$(VERIBLE_LINT) --rules_config $(VERIBLE_RULES) \
	    $$(mk/list_files.sh $(DESIGN_LIST)) $$(mk/list_files.sh $(MACRO_LIST))

# RTL must be as Verible formats it; not part of lint
.PHONY: format-check
format-check: check-lists
	@status=0; \
	for file in $$(mk/list_files.sh $(DESIGN_LIST)); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; \
	exit $$status
