# Test registry
#
# Each line registers one test: name, module under test, C++ testbench,
# parameters of the module as NAME=VALUE (the testbench sees TB_NAME) and the
# random seed. The module's RTL is rtl/TOP.v unless NAME.rtl lists other files
# or -f lists; macro models and every bound checker are always added. NAME.wall
# overrides the wall-clock limit in seconds, and NAME.args adds run-time
# arguments. Tests that differ only in seed and arguments share one model, so
# a testbench with several profiles builds once if a plusarg picks the
# profile. "make test-NAME" runs the test alone in build/NAME.

COMMON_TB := dv/unit/common

# Common blocks
$(call add_test,ram_sp_flop,kp_ram_sp,$(COMMON_TB)/ram_sp_tb.cpp,DEPTH=128 WIDTH=24,1)
$(call add_test,ram_sp_2048x32,kp_ram_sp,$(COMMON_TB)/ram_sp_tb.cpp,DEPTH=2048 WIDTH=32,2)
$(call add_test,ram_sp_1024x16,kp_ram_sp,$(COMMON_TB)/ram_sp_tb.cpp,DEPTH=1024 WIDTH=16,3)
$(call add_test,ram_sp_600x40,kp_ram_sp,$(COMMON_TB)/ram_sp_tb.cpp,DEPTH=600 WIDTH=40,4)
$(call add_test,ram_sp_1500x50,kp_ram_sp,$(COMMON_TB)/ram_sp_tb.cpp,DEPTH=1500 WIDTH=50,5)
$(call add_test,ram_1r1w_flop,kp_ram_1r1w,$(COMMON_TB)/ram_1r1w_tb.cpp,DEPTH=32 WIDTH=40,1)
$(call add_test,ram_1r1w_128x64,kp_ram_1r1w,$(COMMON_TB)/ram_1r1w_tb.cpp,DEPTH=128 WIDTH=64,2)
$(call add_test,ram_1r1w_64x256,kp_ram_1r1w,$(COMMON_TB)/ram_1r1w_tb.cpp,DEPTH=64 WIDTH=256,3)
$(call add_test,ram_1r1w_32x160,kp_ram_1r1w,$(COMMON_TB)/ram_1r1w_tb.cpp,DEPTH=32 WIDTH=160,4)
$(call add_test,ram_1r1w_100x72,kp_ram_1r1w,$(COMMON_TB)/ram_1r1w_tb.cpp,DEPTH=100 WIDTH=72,5)
$(call add_test,ram_1r1w_74x33,kp_ram_1r1w,$(COMMON_TB)/ram_1r1w_tb.cpp,DEPTH=74 WIDTH=33,6)
$(call add_test,fifo,kp_fifo,$(COMMON_TB)/fifo_tb.cpp,WIDTH=12 DEPTH=8,1)
$(call add_test,fifo_depth2,kp_fifo,$(COMMON_TB)/fifo_tb.cpp,WIDTH=70 DEPTH=2,2)
$(call add_test,mul32x16,kp_mul32x16,$(COMMON_TB)/mul32x16_tb.cpp,TAG_W=7,1)
$(call add_test,sync,kp_sync,$(COMMON_TB)/sync_tb.cpp,WIDTH=3,1)

# Reorder buffer
ROB_RTL := rtl/kp_fifo.v rtl/kp_ram_1r1w.v rtl/kp_rob_lowest.v rtl/kp_rob_admit.v \
    rtl/kp_rob_latency.v rtl/kp_rob.v
ROB_TB := dv/unit/rob/rob_tb.cpp
$(call add_test,rob_random,kp_rob,$(ROB_TB) dv/unit/rob/profile_random.cpp,DEPTH=64 NUM_SLOTS=32,1)
$(call add_test,rob_burst,kp_rob,$(ROB_TB) dv/unit/rob/profile_burst.cpp,DEPTH=64 NUM_SLOTS=32,2)
$(call add_test,rob_full,kp_rob,$(ROB_TB) dv/unit/rob/profile_full.cpp,DEPTH=64 NUM_SLOTS=32,3)
$(call add_test,rob_reset,kp_rob,$(ROB_TB) dv/unit/rob/profile_reset.cpp,DEPTH=64 NUM_SLOTS=32,4)
$(call add_test,rob_small,kp_rob,$(ROB_TB) dv/unit/rob/profile_small.cpp,DEPTH=8 NUM_SLOTS=8,5)
$(call add_test,rob_rate,kp_rob,$(ROB_TB) dv/unit/rob/profile_rate.cpp,DEPTH=64 NUM_SLOTS=32,6)
$(call add_test,rob_led,kp_rob,$(ROB_TB) dv/unit/rob/profile_led.cpp,DEPTH=64 NUM_SLOTS=32,7)
rob_random.rtl := $(ROB_RTL)
rob_burst.rtl := $(ROB_RTL)
rob_full.rtl := $(ROB_RTL)
rob_led.rtl := $(ROB_RTL)
rob_reset.rtl := $(ROB_RTL)
rob_small.rtl := $(ROB_RTL)
rob_rate.rtl := $(ROB_RTL)
SIM_TESTS += rob_burst rob_small

# Decision forest
TREE_RTL := rtl/kp_ram_1r1w.v rtl/kp_mul32x16.v rtl/kp_tree_table.v rtl/kp_tree_eval.v \
    rtl/kp_tree_fit.v rtl/kp_tree.v
TREE_MODEL := dv/model/kp_forest.cpp
$(call add_test,tree_load,kp_tree,dv/unit/tree/tree_load_tb.cpp $(TREE_MODEL),,1)
$(call add_test,tree_wake,kp_tree,dv/unit/tree/tree_wake_tb.cpp $(TREE_MODEL),,1)
$(call add_test,tree_overrun,kp_tree,dv/unit/tree/tree_overrun_tb.cpp $(TREE_MODEL),,1)
$(call add_test,tree_latency,kp_tree,dv/unit/tree/tree_latency_tb.cpp $(TREE_MODEL),,1)
$(call add_test,tree_rate,kp_tree,dv/unit/tree/tree_rate_tb.cpp $(TREE_MODEL),,1)
$(call add_test,tree_random,kp_tree,dv/unit/tree/tree_random_tb.cpp $(TREE_MODEL),,1)
$(call add_test,tree_random_seed2,kp_tree,dv/unit/tree/tree_random_tb.cpp $(TREE_MODEL),,2)
$(call add_test,tree_fit,kp_tree,dv/unit/tree/tree_fit_tb.cpp $(TREE_MODEL),ENABLE_FIT=1,1)
$(call add_test,tree_fit_off,kp_tree,dv/unit/tree/tree_fit_tb.cpp $(TREE_MODEL),ENABLE_FIT=0,1)
tree_load.rtl := $(TREE_RTL)
tree_wake.rtl := $(TREE_RTL)
tree_overrun.rtl := $(TREE_RTL)
tree_latency.rtl := $(TREE_RTL)
tree_rate.rtl := $(TREE_RTL)
tree_random.rtl := $(TREE_RTL)
tree_random_seed2.rtl := $(TREE_RTL)
tree_fit.rtl := $(TREE_RTL)
tree_fit_off.rtl := $(TREE_RTL)
SIM_TESTS += tree_load tree_wake

# Channel conditioning and baseline restorer
$(call add_test,fe_random,kp_fe,dv/unit/fe/fe_random_tb.cpp,,1)
$(call add_test,fe_blocks,kp_fe,dv/unit/fe/fe_blocks_tb.cpp,,1)
$(call add_test,fe_freeze,kp_fe,dv/unit/fe/fe_freeze_tb.cpp,,1)
$(call add_test,fe_faults,kp_fe,dv/unit/fe/fe_faults_tb.cpp,,1)
$(call add_test,fe_freeze_half,kp_fe,dv/unit/fe/fe_freeze_half_tb.cpp,,1)
FE_RTL := rtl/kp_mul32x16.v rtl/kp_fe.v
fe_random.rtl := $(FE_RTL)
fe_blocks.rtl := $(FE_RTL)
fe_freeze.rtl := $(FE_RTL)
fe_faults.rtl := $(FE_RTL)
fe_freeze_half.rtl := $(FE_RTL)

# Channel conditioning and trigger
TRIG_RTL := rtl/kp_mul32x16.v rtl/kp_fe.v rtl/kp_trig.v dv/unit/trig/kp_trig_bench.v
$(call add_test,trig_random,kp_trig_bench,dv/unit/trig/trig_random_tb.cpp,,1)
$(call add_test,trig_random_seed2,kp_trig_bench,dv/unit/trig/trig_random_tb.cpp,,2)
$(call add_test,trig_cfd_sweep,kp_trig_bench,dv/unit/trig/trig_cfd_sweep_tb.cpp,,1)
$(call add_test,trig_events,kp_trig_bench,dv/unit/trig/trig_events_tb.cpp,,1)
$(call add_test,trig_tail_hold,kp_trig_bench,dv/unit/trig/trig_tail_hold_tb.cpp,,1)
$(call add_test,trig_step_arm,kp_trig_bench,dv/unit/trig/trig_step_arm_tb.cpp,,1)
trig_random.rtl := $(TRIG_RTL)
trig_random_seed2.rtl := $(TRIG_RTL)
trig_cfd_sweep.rtl := $(TRIG_RTL)
trig_events.rtl := $(TRIG_RTL)
trig_tail_hold.rtl := $(TRIG_RTL)
trig_step_arm.rtl := $(TRIG_RTL)

# Register file, time base and interrupts
CSR_RTL := rtl/kp_sync.v rtl/kp_csr_time.v rtl/kp_csr_channel.v rtl/kp_csr_count.v rtl/kp_csr.v
CSR_TB := dv/unit/csr/csr_tb.cpp
$(call add_test,csr_full,kp_csr,$(CSR_TB),ENABLE_WAVE=1 ENABLE_PSD_MAP=1 ENABLE_COINC=1 ENABLE_FIT=1 TIME_LAG=8,1)
$(call add_test,csr_minimal,kp_csr,$(CSR_TB),ENABLE_WAVE=0 ENABLE_PSD_MAP=0 ENABLE_COINC=0 ENABLE_FIT=0 TIME_LAG=1,2)
$(call add_test,csr_narrow,kp_csr,$(CSR_TB),ENABLE_PSD_MAP=0 TIME_LAG=0 COUNT_W=5,3)
csr_full.rtl := $(CSR_RTL)
csr_minimal.rtl := $(CSR_RTL)
csr_narrow.rtl := $(CSR_RTL)
SIM_TESTS += csr_full csr_narrow

# Integrators and event slots, at several trigger latencies
GATE_RTL := rtl/kp_ram_1r1w.v rtl/kp_gate_peak.v rtl/kp_gate_stuck_shape.v rtl/kp_gate_stuck.v \
    rtl/kp_gate.v
GATE_TB := dv/unit/gate/gate_tb.cpp
$(call add_test,gate_lag4,kp_gate,$(GATE_TB),TRIG_LAG=4,1)
$(call add_test,gate_lag9,kp_gate,$(GATE_TB),TRIG_LAG=9,2)
$(call add_test,gate_lag12,kp_gate,$(GATE_TB),TRIG_LAG=12,3)
$(call add_test,gate_checker,kp_gate,dv/unit/gate/gate_checker_tb.cpp,TRIG_LAG=9,1)
gate_lag4.rtl := $(GATE_RTL)
gate_lag9.rtl := $(GATE_RTL)
gate_lag12.rtl := $(GATE_RTL)
gate_checker.rtl := $(GATE_RTL)
SIM_TESTS += gate_lag9

$(call add_test,channel_random,kp_channel,dv/unit/trig/channel_tb.cpp,,1)
CHANNEL_RTL := rtl/kp_mul32x16.v rtl/kp_fe.v rtl/kp_trig.v rtl/kp_ram_1r1w.v rtl/kp_gate_peak.v \
    rtl/kp_gate_stuck_shape.v rtl/kp_gate_stuck.v rtl/kp_gate.v \
    rtl/kp_pu_edge.v rtl/kp_pu_slot.v rtl/kp_pu_cut.v rtl/kp_pu.v rtl/kp_recover.v rtl/kp_ram_sp.v rtl/kp_fit_mac.v rtl/kp_fit.v \
    rtl/kp_gain.v rtl/kp_channel.v
channel_random.rtl := $(CHANNEL_RTL)
$(call add_test,trig_drift,kp_channel,dv/unit/trig/trig_drift_tb.cpp,,1)
trig_drift.rtl := $(CHANNEL_RTL)
$(call add_test,channel_commit,kp_channel,dv/unit/trig/channel_commit_tb.cpp,,1)
channel_commit.rtl := $(CHANNEL_RTL)
$(call add_test,channel_commit_no_fit,kp_channel,dv/unit/trig/channel_commit_tb.cpp,ENABLE_FIT=0,2)
channel_commit_no_fit.rtl := $(CHANNEL_RTL)
$(call add_test,trig_stuck_span,kp_channel,dv/unit/trig/trig_stuck_span_tb.cpp,,1)
trig_stuck_span.rtl := $(CHANNEL_RTL)
trig_stuck_span.args := +test=span
$(call add_test,trig_stuck_edges,kp_channel,dv/unit/trig/trig_stuck_span_tb.cpp,,1)
trig_stuck_edges.rtl := $(CHANNEL_RTL)
trig_stuck_edges.args := +test=edges
$(call add_test,trig_stuck_loose,kp_channel,dv/unit/trig/trig_stuck_span_tb.cpp,,1)
trig_stuck_loose.rtl := $(CHANNEL_RTL)
trig_stuck_loose.args := +test=loose
$(call add_test,trig_stuck_hold_edges,kp_channel,dv/unit/trig/trig_stuck_span_tb.cpp,,1)
trig_stuck_hold_edges.rtl := $(CHANNEL_RTL)
trig_stuck_hold_edges.args := +test=hold_edges
$(call add_test,trig_stuck_inside,kp_channel,dv/unit/trig/trig_stuck_span_tb.cpp,,1)
trig_stuck_inside.rtl := $(CHANNEL_RTL)
trig_stuck_inside.args := +test=inside
SIM_TESTS += fe_faults trig_drift

# Pile-up inspector, inside the channel
PU_TB := dv/unit/pu/pu_tb.cpp
$(call add_test,pu_windows,kp_channel,$(PU_TB),,1)
$(call add_test,pu_random,kp_channel,$(PU_TB),,1)
$(call add_test,pu_random_seed2,kp_channel,$(PU_TB),,2)
$(call add_test,pu_noise,kp_channel,$(PU_TB),,1)
pu_windows.rtl := $(CHANNEL_RTL)
pu_random.rtl := $(CHANNEL_RTL)
pu_random_seed2.rtl := $(CHANNEL_RTL)
pu_noise.rtl := $(CHANNEL_RTL)
pu_windows.args := +profile=windows
pu_random.args := +profile=random
pu_random_seed2.args := +profile=random
pu_noise.args := +profile=noise
$(call add_test,pu_recover,kp_channel,$(PU_TB),,1)
pu_recover.rtl := $(CHANNEL_RTL)
pu_recover.args := +profile=recover
$(call add_test,pu_fit,kp_channel,$(PU_TB),,1)
pu_fit.rtl := $(CHANNEL_RTL)
pu_fit.args := +profile=fit
SIM_TESTS += pu_windows pu_noise
SIM_TESTS += trig_events fe_freeze channel_random

# Pile-up recovery engine, at the channel's lags and at the shortest ones the
# engine takes (OUT_LAG = EDGE_LAG + 43)
RECOVER_RTL := rtl/kp_mul32x16.v rtl/kp_recover.v
RECOVER_TB := dv/unit/recover/recover_tb.cpp
RECOVER_TESTS := directed random back_to_back reset
$(foreach test,$(RECOVER_TESTS),$(call add_test,recover_$(test),kp_recover,$(RECOVER_TB),,1))
$(foreach test,$(RECOVER_TESTS),$(eval recover_$(test).rtl := $(RECOVER_RTL)))
$(foreach test,$(RECOVER_TESTS),$(eval recover_$(test).args := +test=$(test)))
$(foreach test,$(RECOVER_TESTS),$(call add_test,recover_short_$(test),kp_recover,$(RECOVER_TB),EDGE_LAG=1 OUT_LAG=44,2))
$(foreach test,$(RECOVER_TESTS),$(eval recover_short_$(test).rtl := $(RECOVER_RTL)))
$(foreach test,$(RECOVER_TESTS),$(eval recover_short_$(test).args := +test=$(test)))
SIM_TESTS += recover_directed recover_reset

# Template fit engine
FIT_RTL := rtl/kp_mul32x16.v rtl/kp_ram_sp.v rtl/kp_fit_mac.v rtl/kp_fit.v
FIT_TB := dv/unit/fit/fit_tb.cpp
FIT_TESTS := random extremes edges back_to_back clear timing residual host reset
$(foreach test,$(FIT_TESTS),$(call add_test,fit_$(test),kp_fit,$(FIT_TB),,1))
$(foreach test,$(FIT_TESTS),$(eval fit_$(test).rtl := $(FIT_RTL)))
$(foreach test,$(FIT_TESTS),$(eval fit_$(test).args := +test=$(test)))
$(call add_test,fit_random_seed2,kp_fit,$(FIT_TB),,2)
fit_random_seed2.rtl := $(FIT_RTL)
fit_random_seed2.args := +test=random
SIM_TESTS += fit_edges fit_host

# Gain scaler of one channel
GAIN_RTL := rtl/kp_mul32x16.v rtl/kp_gain.v
GAIN_TESTS := random worst reset
$(foreach test,$(GAIN_TESTS),$(call add_test,gain_$(test),kp_gain,dv/unit/gain/gain_tb.cpp,,1))
$(foreach test,$(GAIN_TESTS),$(eval gain_$(test).rtl := $(GAIN_RTL)))
$(foreach test,$(GAIN_TESTS),$(eval gain_$(test).args := +test=$(test)))

# Tests that also run under the simulator (make sim, or sim-NAME for one)
SIM_TESTS += ram_sp_2048x32 ram_1r1w_64x256 fifo mul32x16 sync

# DMA master
DMA_RTL := rtl/kp_fifo.v rtl/kp_ram_1r1w.v rtl/kp_dma_counter.v rtl/kp_dma_accounting.v \
    rtl/kp_dma_ring.v rtl/kp_dma.v
DMA_TESTS := dma_stream dma_full dma_disable dma_error dma_flush dma_reset dma_rate dma_trace_cut \
    dma_trace_toggle
$(foreach test,$(DMA_TESTS),$(call add_test,$(test),kp_dma,dv/unit/dma/$(test)_tb.cpp,,1))
$(foreach test,$(DMA_TESTS),$(eval $(test).rtl := $(DMA_RTL)))
$(call add_test,dma_counter,kp_dma_counter,dv/unit/dma/dma_counter_tb.cpp,INC_W=12,1)
SIM_TESTS += $(DMA_TESTS)

# Rates and live time
RATE_RTL := rtl/kp_rate_counter.v rtl/kp_rate.v
RATE_TB := dv/unit/rate/rate_tb.cpp
RATE_TESTS := random pps_phase back_to_back reset alarm recovered
$(foreach test,$(RATE_TESTS),$(call add_test,rate_$(test),kp_rate,$(RATE_TB),,1))
$(foreach test,$(RATE_TESTS),$(eval rate_$(test).rtl := $(RATE_RTL)))
$(foreach test,$(RATE_TESTS),$(eval rate_$(test).args := +test=$(test)))
$(call add_test,rate_narrow,kp_rate,$(RATE_TB),COUNT_W=6 TIME_W=10,2)
rate_narrow.rtl := $(RATE_RTL)
rate_narrow.args := +test=random
$(call add_test,rate_recovered_narrow,kp_rate,$(RATE_TB),COUNT_W=6 TIME_W=10,2)
rate_recovered_narrow.rtl := $(RATE_RTL)
rate_recovered_narrow.args := +test=recovered
SIM_TESTS += rate_pps_phase rate_alarm

# Coincidence
COINC_TB := dv/unit/coinc/coinc_tb.cpp
COINC_TESTS := random window_edges all_channels paddle window_limits reset led
$(foreach test,$(COINC_TESTS),$(call add_test,coinc_$(test),kp_coinc,$(COINC_TB),,1))
$(foreach test,$(COINC_TESTS),$(eval coinc_$(test).args := +test=$(test)))
SIM_TESTS += coinc_window_edges coinc_paddle

# Waveform capture
WAVE_RTL := rtl/kp_ram_sp.v rtl/kp_ram_1r1w.v rtl/kp_fifo.v rtl/kp_dma_counter.v \
    rtl/kp_wave_engine.v rtl/kp_wave.v
WAVE_TESTS := wave_shapes wave_random wave_backpressure wave_prescale wave_regs wave_reset
$(foreach test,$(WAVE_TESTS),$(call add_test,$(test),kp_wave,dv/unit/wave/$(test)_tb.cpp,,1))
$(foreach test,$(WAVE_TESTS),$(eval $(test).rtl := $(WAVE_RTL)))
SIM_TESTS += wave_shapes wave_regs wave_reset

# Top level
include dv/tb/top_tests.mk

# Histograms and PSD map
HIST_RTL := rtl/kp_ram_sp.v rtl/kp_mul32x16.v rtl/kp_hist_rmw.v rtl/kp_hist_search.v rtl/kp_hist.v
$(call add_test,hist_random,kp_hist,dv/unit/hist/hist_random_tb.cpp,,1)
hist_random.rtl := $(HIST_RTL)
$(call add_test,hist_rate,kp_hist,dv/unit/hist/hist_rate_tb.cpp,,1)
$(call add_test,hist_saturate,kp_hist,dv/unit/hist/hist_saturate_tb.cpp,COUNT_W=4,1)
hist_rate.rtl := $(HIST_RTL)
hist_saturate.rtl := $(HIST_RTL)
$(call add_test,hist_swap,kp_hist,dv/unit/hist/hist_swap_tb.cpp,,1)
hist_swap.rtl := $(HIST_RTL)
$(call add_test,hist_clear,kp_hist,dv/unit/hist/hist_clear_tb.cpp,,1)
hist_clear.rtl := $(HIST_RTL)
$(call add_test,hist_random_seed2,kp_hist,dv/unit/hist/hist_random_tb.cpp,,2)
$(call add_test,hist_minimal,kp_hist,dv/unit/hist/hist_random_tb.cpp,ENABLE_PSD_MAP=0,3)
hist_random_seed2.rtl := $(HIST_RTL)
hist_minimal.rtl := $(HIST_RTL)

# LED update engine
LED_ENGINE_RTL := rtl/kp_mul32x16.v rtl/kp_led_engine.v
LED_ENGINE_TESTS := corners random smooth clamp timing
$(foreach test,$(LED_ENGINE_TESTS),$(call add_test,led_engine_$(test),kp_led_engine,dv/unit/led/led_engine_tb.cpp,,1))
$(foreach test,$(LED_ENGINE_TESTS),$(eval led_engine_$(test).rtl := $(LED_ENGINE_RTL)))
$(foreach test,$(LED_ENGINE_TESTS),$(eval led_engine_$(test).args := +test=$(test)))

# LED pulser and gain tracking
LED_RTL := rtl/kp_mul32x16.v rtl/kp_led_engine.v rtl/kp_led_track.v rtl/kp_led.v
LED_QUEUE_TESTS := queue track_clear
$(foreach test,$(LED_QUEUE_TESTS),$(call add_test,led_$(test),kp_led,dv/unit/led/led_queue_tb.cpp,,1))
$(foreach test,$(LED_QUEUE_TESTS),$(eval led_$(test).rtl := $(LED_RTL)))
$(foreach test,$(LED_QUEUE_TESTS),$(eval led_$(test).args := +test=$(test)))
LED_FIRE_TESTS := periodic command width window registers
$(foreach test,$(LED_FIRE_TESTS),$(call add_test,led_$(test),kp_led,dv/unit/led/led_fire_tb.cpp,,1))
$(foreach test,$(LED_FIRE_TESTS),$(eval led_$(test).rtl := $(LED_RTL)))
$(foreach test,$(LED_FIRE_TESTS),$(eval led_$(test).args := +test=$(test)))
LED_TRACK_TESTS := verdicts blocks block_1024 misses random tap_timing
$(foreach test,$(LED_TRACK_TESTS),$(call add_test,led_$(test),kp_led,dv/unit/led/led_track_tb.cpp,,1))
$(foreach test,$(LED_TRACK_TESTS),$(eval led_$(test).rtl := $(LED_RTL)))
$(foreach test,$(LED_TRACK_TESTS),$(eval led_$(test).args := +test=$(test)))
$(call add_test,led_reset,kp_led,dv/unit/led/led_reset_tb.cpp,,1)
led_reset.rtl := $(LED_RTL)
led_reset.args := +test=reset
