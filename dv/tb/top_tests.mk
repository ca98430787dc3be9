# Top-level tests of kp_top
#
# The testbench takes the test's name from its folder (top_NAME on the full
# build, top_NAME_min on the minimal one) or from +test=NAME. The tests of a
# build share one model. "make top-long" runs the use-case and forest rate runs,
# which are too long for CI.

TOP_TB := dv/model/kp_forest.cpp dv/model/kp_model.cpp dv/tb/kp_stimulus.cpp \
    dv/tb/kp_axi_slave.cpp dv/tb/kp_harness.cpp dv/tb/kp_top_tests.cpp \
    dv/tb/kp_top_fault_tests.cpp dv/tb/kp_top_corner_tests.cpp dv/model/kp_model_coinc.cpp \
    dv/model/kp_model_hist.cpp dv/model/kp_model_rate.cpp dv/tb/kp_true_live.cpp dv/tb/kp_count_host.cpp \
    dv/tb/kp_top_tests_count.cpp dv/tb/kp_top_tests_live.cpp
TOP_MIN_PARAMS := ENABLE_WAVE=0 ENABLE_PSD_MAP=0 ENABLE_COINC=0 ENABLE_FIT=0

# Use cases 3 and 4, capture and the corner tests
TOP_TB += dv/model/kp_model_wave.cpp dv/tb/kp_trace_ring.cpp dv/tb/kp_top_tests_uc.cpp dv/tb/kp_top_tests_wave.cpp

# Cover points that the other tests leave unreached
TOP_TB += dv/tb/kp_top_tests_cover.cpp

# Hand-worked cases of the models; the registry builds a design model for every
# test, so these take the smallest module and never use it
$(call add_test,forest_model,kp_sync,dv/model/kp_forest_test.cpp dv/model/kp_forest.cpp,WIDTH=1,1)
$(call add_test,count_model,kp_sync,dv/model/kp_model_count_test.cpp dv/model/kp_forest.cpp \
    dv/model/kp_model.cpp dv/model/kp_model_coinc.cpp dv/model/kp_model_hist.cpp dv/model/kp_model_rate.cpp,WIDTH=1,1)
$(call add_test,channel_model,kp_sync,dv/model/kp_model_channel_test.cpp dv/model/kp_forest.cpp \
    dv/model/kp_model.cpp dv/model/kp_model_coinc.cpp,WIDTH=1,1)
$(call add_test,fit_model,kp_sync,dv/model/kp_model_fit_test.cpp dv/model/kp_forest.cpp \
    dv/model/kp_model.cpp dv/model/kp_model_coinc.cpp dv/tb/kp_stimulus.cpp,WIDTH=1,1)

# The LED unit of the model, in every build of the model, and its hand-worked cases
TOP_TB += dv/model/kp_model_led.cpp
count_model.tb += dv/model/kp_model_led.cpp
channel_model.tb += dv/model/kp_model_led.cpp
fit_model.tb += dv/model/kp_model_led.cpp
$(call add_test,led_model,kp_sync,dv/model/kp_model_led_test.cpp dv/model/kp_forest.cpp \
    dv/model/kp_model.cpp dv/model/kp_model_coinc.cpp dv/model/kp_model_led.cpp,WIDTH=1,1)

# name:seed. Every test runs on the full build, the product, and on the minimal
# build, which adds the refusals of the units it leaves out.
TOP_TESTS := single_pulse:1 register_reset:1 baseline_commit:1 poisson:2 close_two:3 \
    close_six:3 close_all:3 pulse_pairs:4 axi_backpressure:8 ring_full:9 ring_disabled:10 \
    axi_slverr:5 axi_decerr:11 stray_response:12 reset_mid_traffic:6 drain_then_reset:13 \
    bank_swap:7 tree_load_rules:1 tree_validate_count:1 time_load:15 close_reasons:27 zero_total:28 \
    trigger_in_freeze:29 fault_undershoot:14 fault_stuck_bit:16 fault_overrange_run:17 \
    fault_drift:18 fault_baseline_ramp_after_trigger:19 fault_gap:20 fault_muon:22 \
    fault_stuck_rate:25 fault_pileup_tail:23 clean_use_case:24 use_case_faults:26 use_case_faults_recover:26 \
    stuck_window_edges:33 fault_stuck_sweep:37 fault_stuck_loose:38
TOP_FULL := $(TOP_TESTS)
TOP_MINIMAL := $(TOP_TESTS) minimal_refused:1

# Use cases 3 and 4, capture and the corner tests of waveform capture
TOP_FULL += bank_swap_edges:24 close_order:25 capture_poisson:27 capture_ring_cases:28 capture_reset:29 \
    capture_poisson_ready:31 capture_meets:32 reconfigure:26
TOP_MINIMAL += use_case_psd_short:22 use_case_psd_guarded_short:22 bank_swap_edges:24 close_order:25 \
    reconfigure:26 capture_minimal:30

# Traces cut by clearing the trace ring's ENABLE, directed and at random
TOP_TB += dv/tb/kp_top_tests_trace_cut.cpp
TOP_FULL += trace_cut_rewrite:141 trace_cut_open:142 trace_ring_toggle:143

# Histograms, rates and coincidence
TOP_FULL += hist_poisson:31 hist_boundary_swap:32 hist_clear:34 hist_reset_clear:35 \
    rate_counters:41 coinc_window:51 coinc_window_255:52 coinc_all_channels:53 coinc_paddle:54 \
    live_time:27 live_time_offset:27 live_time_step:27 live_time_step_offset:27 step_arm:71 freeze_half:72
TOP_MINIMAL += hist_poisson:31 hist_snapshot_rate:33 hist_clear:34 hist_minimal_refused:36 \
    rate_counters:41 rate_pps_retire:42 rate_pps_ring_full:43 rate_back_to_back:44 rate_reset:45 \
    rate_alarm:46 coinc_minimal:55 live_time:22 live_time_offset:22 live_time_step:22 live_time_step_offset:22 step_arm:71 freeze_half:72

# Use case 2: ramps that start after the trigger and bits that stick or come free inside the span, the
# random ramps at four seeds and the random stuck bits at ten
TOP_UC2_FAULTS := fault_ramp_after_trigger_case:141 fault_ramp_after_trigger_1:146 fault_ramp_after_trigger_2:143 \
    fault_ramp_after_trigger_3:144 fault_ramp_after_trigger_4:145 fault_stuck_inside_span_case:151 \
    fault_stuck_inside_span_1:152 fault_stuck_inside_span_2:153 fault_stuck_inside_span_3:154 \
    fault_stuck_inside_span_4:155 fault_stuck_inside_span_5:156 fault_stuck_inside_span_6:157 \
    fault_stuck_inside_span_7:158 fault_stuck_inside_span_8:159 fault_stuck_inside_span_9:160 \
    fault_stuck_inside_span_10:161
TOP_FULL += $(TOP_UC2_FAULTS)
TOP_MINIMAL += $(TOP_UC2_FAULTS)

# Use case 2: bits that stick or come free inside the span where the pulse hides the bit's own steps
TOP_TB += dv/tb/kp_top_tests_stuck_cases.cpp
TOP_STUCK_CASES := fault_stuck_span_a:171 fault_stuck_span_b:172 fault_stuck_span_c:173 fault_stuck_span_d:174 \
    fault_stuck_span_e:175 fault_stuck_span_f:176 fault_stuck_span_g:177 fault_stuck_span_h:178
TOP_FULL += $(TOP_STUCK_CASES)
TOP_MINIMAL += $(TOP_STUCK_CASES)

# Probes: combined faults, span edges, random settings, racing commands and resets
TOP_TB += dv/tb/kp_top_tests_probe.cpp
TOP_PROBES := probe_fault_mix:71 probe_span_edges:72 probe_random_settings:73 \
    probe_swap_commit_race:74 probe_reset_phases:75 probe_backpressure_long:76 probe_pps_read_edges:77 \
    probe_random_faults:78 probe_ring_toggle:79 probe_bl_ref_capture:80 probe_pileup_edges:81 \
    probe_rob_pressure:82 probe_commit_edges:83
TOP_FULL += $(TOP_PROBES)
TOP_MINIMAL += $(TOP_PROBES)

# Pile-up recovery
TOP_TB += dv/tb/kp_top_tests_recover.cpp
TOP_RECOVER := recover_cut:91 recover_faults:92 recover_stuck:93 recover_margin:94 recover_ramp:95 \
    recover_meets:96 recover_registers:97 recover_check:90
TOP_FULL += $(TOP_RECOVER)
TOP_MINIMAL += $(TOP_RECOVER)

# Cover points
TOP_FULL += rob_full:61 tree_command_zero:62
TOP_MINIMAL += rob_full:61 tree_command_zero:62

# Pile-up recovery against the model: pulse pairs and random settings
TOP_TB += dv/tb/kp_top_tests_recover_smoke.cpp
TOP_FULL += recover_smoke:99 recover_random:98
TOP_MINIMAL += recover_smoke:99 recover_random:98

# Template fit: windows, phases, span, bank use and load rules, record select, reset and the use cases.
# The minimal build has no fit, and fit_minimal checks what it does instead.
TOP_TB += dv/tb/kp_top_tests_fit.cpp
TOP_FULL += fit_start_edges:101 fit_lengths:102 fit_phase_boundaries:103 fit_span_faults:104 fit_clear:105 \
    fit_swap_edges:106 fit_load_rules:107 fit_first_swap:108 fit_clear_walk:109 fit_held_read:110 \
    fit_record_select:111 fit_close_together:112 fit_reset:113 fit_latency:115 use_case_rate_fit_short:116
TOP_MINIMAL += fit_minimal:114

# Use cases 3 and 4 with the fit. "make top-psd-fit" runs use case 3 on the full model with the forest on
# the fit features and the combined forest, then the floating-point fit of dv/uc3/fit_reference.py.
TOP_FULL += reconfigure_fit:117 use_case_psd_fit_short:118 recover_fit:119
top_use_case_psd_fit_short.args := +out=$(BUILD_DIR)/top_use_case_psd_fit_short

# LED pulser: fires, windows, LED events, latency beside LED bursts, scaling, tracking, misses, reset
# and live time
TOP_TB += dv/tb/kp_top_tests_led.cpp dv/tb/kp_top_tests_led_track.cpp
TOP_LED := led_fire_period:121 led_window_edges:122 led_event_reasons:123 led_burst_latency:124 \
    led_scale_features:125 led_track_control:126 led_miss_busy:127 led_reset:128 led_dead_window:129
TOP_FULL += $(TOP_LED)
TOP_MINIMAL += $(TOP_LED)

# LED pulser and gain tracking: a first run of fires, LED events, one block and one round of updates
TOP_TB += dv/tb/kp_top_tests_led_smoke.cpp
TOP_FULL += led_smoke:131
TOP_MINIMAL += led_smoke:131

# Use cases 1, 2 and 4 and use case 3's live time with the LED on every channel, and the short drift run
TOP_TB += dv/tb/kp_top_tests_led_uc.cpp
TOP_LED_UC := led_use_case_rate_short:21 led_use_case_faults:26 led_reconfigure:26
TOP_FULL += $(TOP_LED_UC) led_live_time_step:27
TOP_MINIMAL += $(TOP_LED_UC) led_live_time_step:22 led_drift_short:22

# Slot release after late fields far longer than the event, with a third pulse around the free edge
TOP_TB += dv/tb/kp_top_tests_slot.cpp
TOP_FULL += slot_free_late:141
TOP_MINIMAL += slot_free_late:141

top_test = $(word 1,$(subst :, ,$(1)))
top_seed = $(word 2,$(subst :, ,$(1)))
$(foreach test,$(TOP_FULL),$(call add_test,top_$(call top_test,$(test)),kp_top,$(TOP_TB),,$(call top_seed,$(test))))
$(foreach test,$(TOP_FULL),$(eval top_$(call top_test,$(test)).rtl := -f $(RTL_LIST.full)))
$(foreach test,$(TOP_MINIMAL),$(call add_test,top_$(call top_test,$(test))_min,kp_top,$(TOP_TB),$(TOP_MIN_PARAMS),$(call top_seed,$(test))))
$(foreach test,$(TOP_MINIMAL),$(eval top_$(call top_test,$(test))_min.rtl := -f $(RTL_LIST.minimal)))

# Use case 3's live time over four intervals of 1,000,000 cycles, outside CI,
# with the level re-arm alone and with the step arm
define LIVE_LONG_RULE
.PHONY: $(1)
$(1): build-top_live_time_min
	@mkdir -p $(BUILD_DIR)/top_$(2)_min
	mk/run_test.sh 3600 $(BUILD_DIR)/top_$(2)_min $(abspath $(call model_dir,top_live_time_min))/obj/Vdut \
	    +test=$(2) +seed=23
	@cat $(BUILD_DIR)/top_$(2)_min/status
	@test "$$$$(cat $(BUILD_DIR)/top_$(2)_min/status)" = pass
endef
$(eval $(call LIVE_LONG_RULE,live-time-long,live_time_long))
$(eval $(call LIVE_LONG_RULE,live-time-step-long,live_time_step_long))

# Long runs outside CI, on the models of the CI tests: use case 1 on both builds
# (the full build with the widest coincidence window) and the forest rate on the
# full build
define TOP_LONG_ENTRY
$(1).top := kp_top
$(1).tb := $(TOP_TB)
$(1).params := $(2)
$(1).seed := $(3)
$(1).wall := 3600
$(1).rtl := -f $(4)
endef
$(eval $(call TOP_LONG_ENTRY,top_use_case_rate_min,$(TOP_MIN_PARAMS),21,$(RTL_LIST.minimal)))
$(eval $(call TOP_LONG_ENTRY,top_use_case_rate,,21,$(RTL_LIST.full)))
$(eval $(call TOP_LONG_ENTRY,top_forest_rate,,30,$(RTL_LIST.full)))
TOP_LONG := top_use_case_rate_min top_use_case_rate top_forest_rate
$(foreach test,$(TOP_LONG),$(eval $(call TEST_RULES,$(test),$(call model_dir,$(test)))))

.PHONY: top-long
top-long: $(foreach test,$(TOP_LONG),$(BUILD_DIR)/$(test)/status)
	@mk/summary.sh $(KNOWN_ISSUES) $(BUILD_DIR) $(TOP_LONG)

# Top-level tests that also run under the second simulator (make sim)
SIM_TESTS += top_single_pulse_min top_close_two_min

# Use case 3 on the minimal model: the run, then the floating-point reference on its files. Outside CI,
# with recovery on: use case 3 with a second pulse on half the pulses, and the recovered-pair figures. The
# guarded runs take use case 2's channel set, under which the span's stuck rules judge the clean pulses.
top_use_case_psd_short_min.args := +out=$(BUILD_DIR)/top_use_case_psd_short_min
top_use_case_psd_guarded_short_min.args := +out=$(BUILD_DIR)/top_use_case_psd_guarded_short_min
PSD_MODEL = $(call model_dir,top_use_case_psd_short_min)

# A sixth argument names the CI test whose model runs, the minimal one by default, and a seventh how many
# lines of the run's log to show, 3 by default
define PSD_RULE
.PHONY: $(1)
$(1): build-$(or $(6),top_use_case_psd_short_min)
	@mkdir -p $(BUILD_DIR)/$(2)
	@ln -sfn $$(abspath $$(if $(6),$$(call model_dir,$(6)),$$(PSD_MODEL)))/obj $(BUILD_DIR)/$(2)/obj
	mk/run_test.sh 7200 $(BUILD_DIR)/$(2) $(BUILD_DIR)/$(2)/obj/Vdut +test=$(3) +seed=23 +out=$(BUILD_DIR)/$(2)
	@tail -n $(or $(7),3) $(BUILD_DIR)/$(2)/run.log
	@test "$$$$(cat $(BUILD_DIR)/$(2)/status)" = pass
	@python3 dv/uc3/$(4) $(5) $(BUILD_DIR)/$(2) > $(BUILD_DIR)/$(2)/reference.log; \
	  code=$$$$?; cat $(BUILD_DIR)/$(2)/reference.log; exit $$$$code
endef
$(eval $(call PSD_RULE,top-psd,top_use_case_psd_min,use_case_psd,psd_reference.py,--min-pulses 100000))
$(eval $(call PSD_RULE,top-psd-guarded,top_use_case_psd_guarded_min,use_case_psd_guarded,psd_reference.py,\
    --min-pulses 100000,,4))
$(eval $(call PSD_RULE,top-psd-recover,top_use_case_psd_recover_min,use_case_psd_recover,recovery_reference.py,\
    --mode mixed --gamma-limit 0.1 --min-pulses 100000))
$(eval $(call PSD_RULE,recover-pairs,top_recover_pairs_min,recover_pairs,recovery_reference.py,\
    --mode pairs --gamma-limit 0.5 --neutron-limit 5 --min-recovered 20000))
$(eval $(call PSD_RULE,top-psd-fit,top_use_case_psd_fit,use_case_psd_fit,fit_reference.py,\
    --min-pulses 50000,top_use_case_psd_fit_short))

# Use case 1 with recovery on both builds, outside CI
$(eval $(call TOP_LONG_ENTRY,top_use_case_rate_recover_min,$(TOP_MIN_PARAMS),21,$(RTL_LIST.minimal)))
$(eval $(call TOP_LONG_ENTRY,top_use_case_rate_recover,,21,$(RTL_LIST.full)))
TOP_LONG_RECOVER := top_use_case_rate_recover_min top_use_case_rate_recover
$(foreach test,$(TOP_LONG_RECOVER),$(eval $(call TEST_RULES,$(test),$(call model_dir,$(test)))))

.PHONY: top-long-recover
top-long-recover: $(foreach test,$(TOP_LONG_RECOVER),$(BUILD_DIR)/$(test)/status)
	@mk/summary.sh $(KNOWN_ISSUES) $(BUILD_DIR) $(TOP_LONG_RECOVER)

# Use cases 1 and 2 with the fit on the full build, outside CI. Use case 2 takes the seed of
# use_case_faults_recover, so that both runs see the same pulses.
$(eval $(call TOP_LONG_ENTRY,top_use_case_rate_fit,,21,$(RTL_LIST.full)))
$(eval $(call TOP_LONG_ENTRY,top_use_case_faults_fit,,26,$(RTL_LIST.full)))
TOP_LONG_FIT := top_use_case_rate_fit top_use_case_faults_fit
$(foreach test,$(TOP_LONG_FIT),$(eval $(call TEST_RULES,$(test),$(call model_dir,$(test)))))

.PHONY: top-long-fit
top-long-fit: $(foreach test,$(TOP_LONG_FIT),$(BUILD_DIR)/$(test)/status)
	@mk/summary.sh $(KNOWN_ISSUES) $(BUILD_DIR) $(TOP_LONG_FIT)

# Use case 1 with the LED on both builds, in top-long
$(eval $(call TOP_LONG_ENTRY,top_led_use_case_rate_min,$(TOP_MIN_PARAMS),21,$(RTL_LIST.minimal)))
$(eval $(call TOP_LONG_ENTRY,top_led_use_case_rate,,21,$(RTL_LIST.full)))
TOP_LONG_LED := top_led_use_case_rate_min top_led_use_case_rate
$(foreach test,$(TOP_LONG_LED),$(eval $(call TEST_RULES,$(test),$(call model_dir,$(test)))))
TOP_LONG += $(TOP_LONG_LED)
top-long: $(foreach test,$(TOP_LONG_LED),$(BUILD_DIR)/$(test)/status)

# The LED drift run outside CI on the minimal model: the run without drift and the run with it side by side,
# then use case 3's gammas classed NEUTRON in the two compared
.PHONY: top-led-drift
top-led-drift: build-top_led_drift_short_min
	@for run in led_drift led_drift_steady; do \
	  mkdir -p $(BUILD_DIR)/top_$${run}_min; \
	  mk/run_test.sh 14400 $(BUILD_DIR)/top_$${run}_min $(abspath $(call model_dir,top_led_drift_short_min))/obj/Vdut \
	    +test=$$run +seed=23 +out=$(BUILD_DIR)/top_$${run}_min & \
	done; wait
	@tail -n 24 $(BUILD_DIR)/top_led_drift_min/run.log
	@tail -n 3 $(BUILD_DIR)/top_led_drift_steady_min/run.log
	@test "$$(cat $(BUILD_DIR)/top_led_drift_min/status)" = pass
	@test "$$(cat $(BUILD_DIR)/top_led_drift_steady_min/status)" = pass
	python3 dv/uc3/led_drift_compare.py --min-gammas 5000 $(BUILD_DIR)/top_led_drift_steady_min \
	    $(BUILD_DIR)/top_led_drift_min
