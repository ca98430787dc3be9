# Top-level tests of kp_top
#
# A registered test builds its own model, so CI runs only the set below. The
# testbench takes the test's name from its build folder (top_NAME or
# top_NAME_min), or from +test=NAME. "make top-all" runs every test on two
# shared models, one per shipped build, and "make top-long" the long runs.

TOP_TB := dv/model/kp_forest.cpp dv/model/kp_model.cpp dv/tb/kp_stimulus.cpp \
    dv/tb/kp_axi_slave.cpp dv/tb/kp_harness.cpp dv/tb/kp_top_tests.cpp
TOP_MIN_PARAMS := ENABLE_WAVE=0 ENABLE_PSD_MAP=0 ENABLE_COINC=0

# Hand-worked cases of the forest model; the registry builds a design model for
# every test, so this one takes the smallest module and never uses it
$(call add_test,forest_model,kp_sync,dv/model/kp_forest_test.cpp dv/model/kp_forest.cpp,WIDTH=1,1)

# CI set
$(call add_test,top_single_pulse,kp_top,$(TOP_TB),,1)
$(call add_test,top_register_reset,kp_top,$(TOP_TB),,1)
$(call add_test,top_poisson_min,kp_top,$(TOP_TB),$(TOP_MIN_PARAMS),2)
$(call add_test,top_close_six_min,kp_top,$(TOP_TB),$(TOP_MIN_PARAMS),3)
$(call add_test,top_pulse_pairs_min,kp_top,$(TOP_TB),$(TOP_MIN_PARAMS),4)
$(call add_test,top_axi_slverr_min,kp_top,$(TOP_TB),$(TOP_MIN_PARAMS),5)
$(call add_test,top_reset_mid_traffic_min,kp_top,$(TOP_TB),$(TOP_MIN_PARAMS),6)
$(call add_test,top_bank_swap_min,kp_top,$(TOP_TB),$(TOP_MIN_PARAMS),7)
TOP_CI := top_single_pulse top_register_reset top_poisson_min top_close_six_min \
    top_pulse_pairs_min top_axi_slverr_min top_reset_mid_traffic_min top_bank_swap_min
$(foreach test,$(TOP_CI),$(eval $(test).rtl := -f $$(RTL_LIST.$(if $(findstring _min,$(test)),minimal,full))))

# Every test on a shared model per build; name:build:seed
TOP_ALL := single_pulse:full:1 register_reset:full:1 poisson:full:2 bank_swap:full:7 \
    single_pulse:minimal:1 register_reset:minimal:1 minimal_refused:minimal:1 \
    baseline_commit:minimal:1 poisson:minimal:2 close_two:minimal:3 close_six:minimal:3 \
    close_all:minimal:3 pulse_pairs:minimal:4 axi_backpressure:minimal:8 ring_full:minimal:9 \
    ring_disabled:minimal:10 axi_slverr:minimal:5 axi_decerr:minimal:11 \
    stray_response:minimal:12 reset_mid_traffic:minimal:6 drain_then_reset:minimal:13 \
    bank_swap:minimal:7 fault_undershoot:minimal:14 tree_load_rules:minimal:1 \
    time_load:minimal:15
TOP_LONG := use_case_rate:minimal:21

top_name = top_$(word 1,$(subst :, ,$(1)))_$(word 2,$(subst :, ,$(1)))
top_build = $(word 2,$(subst :, ,$(1)))

# A failed build leaves no model, which each run then reports as nobuild
define TOP_MODEL
.PHONY: build-top-$(1)
build-top-$(1):
	@mkdir -p $(BUILD_DIR)/tb_$(1)
	@rm -f $(BUILD_DIR)/tb_$(1)/obj/Vdut
	-$(VERILATOR) $(VERILATOR_TEST_FLAGS) --Mdir $(BUILD_DIR)/tb_$(1)/obj --top-module kp_top \
	    $(addprefix -G,$(BUILD_PARAMS.$(1))) \
	    -CFLAGS "-I$(abspath dv/common) $(addprefix -DTB_,$(BUILD_PARAMS.$(1)))" \
	    +incdir+rtl -f $(MACRO_LIST) $(CHECKERS) -f $(RTL_LIST.$(1)) $(abspath $(TOP_TB)) \
	    > $(BUILD_DIR)/tb_$(1)/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $(BUILD_DIR)/tb_$(1)/obj -f Vdut.mk $(VERILATOR_MAKE_VARS) \
	    >> $(BUILD_DIR)/tb_$(1)/build.log 2>&1
endef
$(foreach build,$(BUILDS),$(eval $(call TOP_MODEL,$(build))))

# The run folder holds a link to the shared model, so that the name is found
$(foreach test,$(TOP_ALL) $(TOP_LONG),$(eval $(call top_name,$(test)).seed := $(word 3,$(subst :, ,$(test)))))
top_use_case_rate_minimal.wall := 3600

define TOP_RUN
$(BUILD_DIR)/$(call top_name,$(1))/status: build-top-$(call top_build,$(1))
$(call STATUS_RULES,$(call top_name,$(1)),$(BUILD_DIR)/$(call top_name,$(1)),test -x $(BUILD_DIR)/tb_$(call top_build,$(1))/obj/Vdut && ln -sfn $(abspath $(BUILD_DIR))/tb_$(call top_build,$(1))/obj $(BUILD_DIR)/$(call top_name,$(1))/obj,run-$(call top_name,$(1)))
endef
$(foreach test,$(TOP_ALL) $(TOP_LONG),$(eval $(call TOP_RUN,$(test))))

.PHONY: top-all top-long
top-all: $(foreach test,$(TOP_ALL),$(BUILD_DIR)/$(call top_name,$(test))/status)
	@mk/summary.sh $(KNOWN_ISSUES) $(BUILD_DIR) $(foreach test,$(TOP_ALL),$(call top_name,$(test)))

top-long: $(foreach test,$(TOP_LONG),$(BUILD_DIR)/$(call top_name,$(test))/status)
	@mk/summary.sh $(KNOWN_ISSUES) $(BUILD_DIR) $(foreach test,$(TOP_LONG),$(call top_name,$(test)))
