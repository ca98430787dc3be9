# Test build, run and summary; tests are registered in dv/tests.mk

TEST_WALL ?= 300
TEST_SEED ?= 1
KNOWN_ISSUES := dv/known_issues.txt

VERILATOR ?= verilator
# Split output and light C++ optimisation: a large model compiles in parallel
# in seconds rather than minutes at -Os in one file, and runs nearly as fast
VERILATOR_TEST_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --prefix Vdut -O2 \
    --output-split 20000 --output-split-cfuncs 2000
VERILATOR_MAKE_VARS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# The test models carry line, branch and cover-property coverage, so that
# make coverage reads the data of the test run and builds nothing of its own.
# COVERAGE=0 leaves it out, as the mutant runs do.
COVERAGE ?= 1
VERILATOR_COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)

# Settings of one test
test_top = $($(1).top)
test_rtl = $(or $($(1).rtl),rtl/$($(1).top).v)
test_seed = $(or $($(1).seed),$(TEST_SEED))
test_wall = $(or $($(1).wall),$(TEST_WALL))
test_sources = +incdir+rtl -f $(MACRO_LIST) $(CHECKERS) $(call test_rtl,$(1)) $(abspath $($(1).tb))
test_model_flags = --top-module $(call test_top,$(1)) \
    $(addprefix -G,$($(1).params)) \
    -CFLAGS "-I$(abspath dv/common) $(addprefix -DTB_,$($(1).params))" \
    $(call test_sources,$(1))
test_run_args = +seed=$(call test_seed,$(1)) +verilator+seed+$(call test_seed,$(1)) \
    +verilator+rand+reset+2 $($(1).args)

# add_test name, top, testbench, parameters, seed
define add_test_entry
TESTS += $(1)
$(1).top := $(2)
$(1).tb := $(3)
$(1).params := $(4)
$(1).seed := $(5)
endef
add_test = $(eval $(call add_test_entry,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),$(strip $(5))))

# Outcome of one test in FOLDER/status (pass, fail, timeout or nobuild), and a
# target that fails unless it passed. Arguments: test, folder, build command,
# target name.
define STATUS_RULES
.PHONY: $(4)

$(2)/status: FORCE
	@mkdir -p $(2)
	@rm -f $$@ $(2)/coverage.dat $(2)/exit_code
	@if $(3) > $(2)/build.log 2>&1; then \
	  mk/run_test.sh $(call test_wall,$(1)) $(2) $(2)/obj/Vdut $(call test_run_args,$(1)) \
	    +verilator+coverage+file+$(2)/coverage.dat; \
	else \
	  echo nobuild > $$@; \
	fi
	@echo "$(4): $$$$(cat $$@)"

$(4): $(2)/status
	@test "$$$$(cat $$<)" = pass || { tail -n 20 $(2)/*.log; exit 1; }
endef

# Tests with the same module, sources, testbench and parameters share one
# Verilator model in build/model_TOP_KEY, built once a run; each test runs it
# through a link in its own folder, so a testbench still finds its test's name
# in its path. The tool skips an unchanged verilation, and make recompiles only
# what changed.
model_key = $(shell printf '%s' '$(call test_model_flags,$(1))' | md5sum | cut -c1-10)
model_dir = $(BUILD_DIR)/model_$(call test_top,$(1))_$(call model_key,$(1))

# A model that fails to build loses its binary, and its tests report nobuild
define MODEL_RULES
.PHONY: build-$(notdir $(2))

build-$(notdir $(2)):
	@mkdir -p $(2)
	-@$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(VERILATOR_COVERAGE_FLAGS) --Mdir $(2)/obj $(call test_model_flags,$(1)) \
	    > $(2)/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $(2)/obj -f Vdut.mk $(VERILATOR_MAKE_VARS) \
	    >> $(2)/build.log 2>&1 || \
	  { rm -f $(2)/obj/Vdut; echo "model $(notdir $(2)) did not build, see $(2)/build.log"; }
endef

define TEST_RULES
$(if $(defined_$(2)),,$(eval $(call MODEL_RULES,$(1),$(2)))$(eval defined_$(2) := 1))
.PHONY: build-$(1)

build-$(1): build-$(notdir $(2))

$(BUILD_DIR)/$(1)/status: build-$(notdir $(2))

$(call STATUS_RULES,$(1),$(BUILD_DIR)/$(1),rm -rf $(BUILD_DIR)/$(1)/obj && ln -sfn $(abspath $(2))/build.log $(BUILD_DIR)/$(1)/model.log && test -x $(2)/obj/Vdut && ln -sfn $(abspath $(2))/obj $(BUILD_DIR)/$(1)/obj,test-$(1))
endef

include dv/tests.mk

$(foreach test,$(TESTS),$(eval $(call TEST_RULES,$(test),$(call model_dir,$(test)))))

.PHONY: test FORCE
FORCE:

test: $(foreach test,$(TESTS),$(BUILD_DIR)/$(test)/status)
	@mk/summary.sh $(KNOWN_ISSUES) $(BUILD_DIR) $(TESTS)
