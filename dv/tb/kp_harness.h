// Top-level testbench of kp_top: drivers, host ring, model in lockstep and record checks
//
// Slots. The specification gives the coincidence result's edge, but not the lags of the close,
// the integrators and admission from which the other late fields and the class are counted. So the
// model knows the edge a slot is freed only when the coincidence result comes last and no other
// slot can be due with it. Otherwise it holds the slot surely up to the earliest edge the figures
// allow and possibly up to the latest, plus the wait behind 31 other slots. When a channel could
// arm only if such a slot were free, the stimulus is ambiguous: the model counts it, and a test
// fails on it unless it states that it expects it. Random stimulus keeps clear of it because an
// event lasts at least 65 samples past its close, so a third pulse meets an uncertain slot only
// with short gates, long late fields and pulses close together (top_slot_free_late).
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdut.h"
#include "kp_axi_slave.h"
#include "../model/kp_model.h"
#include "../model/kp_model_led.h"
#include "../../include/kp_regs.h"
#include "kp_fit_weights.h"
#include "kp_stimulus.h"
#include "kp_tb.h"

#ifndef TB_ENABLE_COINC
#define TB_ENABLE_COINC 1
#endif
#ifndef TB_ENABLE_WAVE
#define TB_ENABLE_WAVE 1
#endif
#ifndef TB_ENABLE_PSD_MAP
#define TB_ENABLE_PSD_MAP 1
#endif
#ifndef TB_ENABLE_FIT
#define TB_ENABLE_FIT 1
#endif

namespace kp {

struct ApbAccess {
    uint32_t address = 0;
    uint32_t data = 0;
    bool write = false;
    uint8_t strobe = 0xF;
    bool done = false;
    bool aborted = false;
    bool slverr = false;
    bool model_accepts = true;
    uint32_t rdata = 0;
    int64_t index = -1;
};

// Channel settings of the tests, in register form
struct ChannelSetup {
    uint32_t word[kConfigWords] = {};
};

ChannelSetup standard_channel(int offset_lsb, int long_gate = 200);
ChannelSetup use_case_channel(int offset_lsb);
ForestBank shape_forest(int trees, bool inverted);

struct RingCounters {
    uint32_t written = 0;
    uint32_t drop_full = 0;
    uint32_t drop_error = 0;
    uint32_t drop_disabled = 0;
};

// LED settings as the host writes them. led_setup() writes every register, LED_CTRL last; a
// reference of 0 leaves that channel's LED_REF as it is.
struct LedSetup {
    uint32_t period = 8192;
    int width = 4;
    int delay = 16;
    int window = 16;
    uint16_t mask = 0xFFFF;
    int avg = 4;
    int smooth = 1;
    int32_t low = 0;
    int32_t high = INT32_MAX;
    uint16_t gain_min = 0x2000;
    uint16_t gain_max = 0x7FFF;
    uint16_t miss_limit = 16;
    bool enable = true;
    bool track = true;
    bool scale = true;
    uint32_t reference[kNumChannels] = {};
};

// The use cases' LED settings, with the band at half and twice the nominal TOTAL
LedSetup use_case_led(int32_t nominal_total);

// The physical LED: the light the harness adds to each lit lane, lag samples after the fire
struct LedLight {
    PulseShape shape = gamma_shape();
    double amplitude = 1000;
    // Relative rms spread of each pulse's amplitude
    double spread = 0;
    int lag = 20;
};

struct CheckOptions {
    bool expect_no_drops = true;
    bool allow_ambiguous = false;
    bool rob_drops = false;
    // Fail when the fit monitor is not bound, as in a run on a netlist
    bool fit_features = false;
};

class Harness {
  public:
    Harness(int argc, char** argv, const char* name, uint64_t max_cycles);

    // Clock and reset
    void cycle();
    void run(uint64_t cycles);
    void reset(int cycles = 8, bool with_fabric = true);

    // APB
    std::shared_ptr<ApbAccess> post(uint32_t address, uint32_t data, bool write);
    ApbAccess write(uint32_t address, uint32_t data);
    uint32_t read(uint32_t address, bool* slverr = nullptr);
    void expect_write(uint32_t address, uint32_t data, bool refused, const char* what);
    bool model_write(uint32_t address, uint32_t data, const char* what);

    // Set-up
    void configure_channel(int channel, const ChannelSetup& setup);
    void load_bank(int bank, const ForestBank& forest);

    // Template fit. Channel -1 writes every channel through FIT_SETTING_ALL and FIT_WEIGHT_ALL. The
    // model decides each write and gives the result, and the design must agree. load_fit() expects the
    // setting and the window's weight words of every phase to be accepted. clear_bank() returns once
    // the walk has ended.
    bool write_fit_setting(int bank, int channel, uint32_t word);
    bool write_fit_weight(int bank, int channel, int phase, int entry, uint32_t word);
    void load_fit(int bank, int channel, uint32_t setting, const FitWeights& weights);
    bool clear_bank(int bank);
    void standard_setup(int offset_lsb, uint32_t channel_mask = 0xFFFF, bool gap_commit = true);
    void commit(bool gap = true);
    void start_ring(uint32_t size_bytes, bool enable = true, uint32_t flush_timeout = 64);
    void set_run(bool run);
    // Fresh lanes from a seed, with no pulses or faults
    void seed_lanes(uint64_t lane_seed);

    // LED. The model decides every LED write and the design must agree; led_write() returns
    // whether the model accepted it. led_fire_command() writes LED_FIRE and returns the access.
    bool led_port() const;
    void led_setup(const LedSetup& setup);
    bool led_write(uint32_t address, uint32_t data, const char* what);
    ApbAccess led_fire_command();
    // A read of the LED page, checked against the model; an address past the page expects PSLVERR
    uint32_t led_read(uint32_t address);
    // Lanes the LED lights, whatever LED_MASK says (a dark fibre is masked but not lit)
    void set_lit(uint16_t mask) { lit_ = mask; }
    uint16_t lit() const { return lit_; }
    LedLight led_light[kNumChannels];
    void set_led_light(const LedLight& light);
    // Detector gain of a lane over the sample index, for physics and LED pulses alike
    void set_gain_drift(int channel, std::function<double(int64_t)> gain);
    double true_gain(int channel, int64_t index) const;
    // Ideal TOTAL of one LED pulse of a channel at unit gain over a gate from -8 to end samples
    int32_t led_nominal_total(int channel, int gate_end = 199) const;
    // Waits until no window, decision or update is open, then reads every LED register, the
    // rate unit's running state aside, and IRQ_STATUS.LED against the model
    void check_led(const char* when);
    const LedModel& led() const { return model.led(); }
    // Rising edges of led_fire, as fire edges
    std::vector<int64_t> fires_seen;
    // Reads GAIN after every update the model writes and checks it
    bool watch_gains = false;
    uint64_t gains_watched = 0;

    // End of a test
    void drain(uint64_t limit = 200000);
    RingCounters ring_counters();
    void check_records(const CheckOptions& options);
    void check_counters(const CheckOptions& options);
    // Features 8 to 11 of every closing slot against the model's events of its channel in close order,
    // with every feature final at close. check_records() runs it too.
    void check_fit_features(const CheckOptions& options);
    int finish();

    Bench<Vdut> bench;
    BuildOptions build;
    BlockModel model;
    AxiSlave axi;
    std::vector<Lane> lanes;
    uint64_t seed;

    // Host ring consumer
    bool consume = true;
    int poll_period = 200;
    uint64_t ring_base = 0x10'0000'0000ull;
    uint32_t ring_size = 0;
    uint32_t ring_tail = 0;
    std::vector<std::array<uint32_t, kRecordWords>> received;

    // PPS high from an index for a number of cycles
    std::vector<std::pair<int64_t, int>> pps_pulses;

    // Called after every edge out of reset, once the model has taken it
    std::vector<std::function<void()>> after_edge;

    // Called at the end of every reset(), where a test may write registers before its set-up
    std::function<void()> after_reset;

    // Features and final bits of every slot at its close, from the fit monitor
    std::vector<SlotReport> closes;

    // BUILD of this build
    static uint32_t build_register();

    // Measured figures
    uint64_t records_checked = 0;
    uint64_t fit_events_checked = 0;
    bool rst_n() const { return rst_n_; }
    const LaneSample& lane_sample(int channel) const { return lane_now_[channel]; }

  private:
    void drive();
    void observe_and_clock();
    void poll_ring();
    void check_fit_access(const ApbAccess& access);

    bool rst_n_ = false;
    bool reset_fabric_ = true;
    bool invalid_lanes_ = false;
    bool pps_now_ = false;
    std::deque<std::shared_ptr<ApbAccess>> apb_queue_;
    std::shared_ptr<ApbAccess> apb_current_;
    bool apb_access_phase_ = false;
    std::shared_ptr<ApbAccess> ring_read_;
    std::shared_ptr<ApbAccess> ring_write_;
    uint64_t next_poll_ = 0;
    LaneSample lane_now_[kNumChannels];

    // LED
    void observe_led(bool level);
    void watch_gain_updates();
    size_t next_watched_ = 0;
    std::deque<std::pair<int, std::shared_ptr<ApbAccess>>> gain_reads_;
    uint16_t lit_ = 0;
    bool led_level_ = false;
    std::function<double(int64_t)> drift_[kNumChannels];
    std::mt19937_64 led_spread_[kNumChannels];
};

// Tests kept in files of their own register here
struct TopTest {
    std::function<void(Harness&)> run;
    uint64_t max_cycles = 0;
};
std::map<std::string, TopTest>& extra_top_tests();

}  // namespace kp
