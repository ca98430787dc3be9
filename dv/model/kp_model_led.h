// Reference LED pulser, LED windows, channel gains and gain tracking
#pragma once

#include <algorithm>
#include <climits>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace kp {

struct Event;

constexpr int kLedChannels = 16;
constexpr int64_t kLedMinGap = 8192;
constexpr int64_t kLedServiceLag = 4096;
constexpr int kLedUpdateLag = 96;
constexpr int kLedDecideLag = 11;
constexpr int kLedAvgMax = 10;
constexpr uint32_t kLedMinPeriod = 8192;
constexpr uint16_t kLedReasonMask = 0xFF;
constexpr uint16_t kGainOne = 0x4000;
constexpr int kGainFraction = 14;
// A slot latches GAIN as it stands after edge t + 10
constexpr int kGainLatchLag = 10;
// Extra close lag while SCALE is set
constexpr int kScaleLag = 14;

// Update arithmetic: the bisection target, the smoothed step and the clamped gain
uint16_t led_target(uint32_t mean, uint32_t reference);
int32_t led_step(int32_t difference, int smooth);
uint16_t led_new_gain(uint16_t gain, uint16_t target, int smooth, uint16_t gain_min, uint16_t gain_max);
bool led_out_of_range(uint16_t target, uint16_t gain_min, uint16_t gain_max);

// floor(F * G / 2^14), saturated to 32 bits or, for PEAK, to 21 bits
int32_t scale_feature(int32_t value, uint16_t gain, bool peak);
// Features 0 to 5, 8 and 9 scale; RISE, TOT, FIT_ENERGY and FIT_RESIDUAL stay raw
bool feature_scales(int feature);

// LED registers as they stand
struct LedSettings {
    bool enable = false;
    bool track = false;
    bool scale = false;
    uint32_t period = kLedMinPeriod;
    int width = 1;
    int delay = 0;
    int window = 1;
    uint16_t mask = 0;
    int avg = 0;
    int smooth = 0;
    int32_t low = 0;
    int32_t high = INT32_MAX;
    uint16_t gain_min = 0;
    uint16_t gain_max = 0xFFFF;
    uint16_t miss_limit = 0;
};

// One fire, with the settings it took and what its window saw
struct LedFire {
    int64_t edge = 0;
    uint64_t time = 0;
    bool command = false;
    int width = 1;
    int delay = 0;
    int window = 1;
    uint16_t mask = 0;

    // Channels with an LED trigger, inside an event at a window index, and counted at the decision
    uint16_t triggered = 0;
    uint16_t inside = 0;
    uint16_t missed = 0;
    uint16_t busy = 0;
    bool decided = false;

    // Channels whose first LED event was admitted, and how it was judged
    uint16_t seen = 0;
    uint16_t good = 0;
    uint16_t outlier = 0;

    int64_t first() const { return edge + delay; }
    int64_t last() const { return edge + delay + window - 1; }
    int64_t decide_edge() const { return edge + delay + window + kLedDecideLag; }
    bool covers(int channel, int64_t t) const { return ((mask >> channel) & 1) && t >= first() && t <= last(); }
};

// One update of the engine; cancelled when TRACK was cleared before it wrote
struct LedUpdate {
    int channel = 0;
    int64_t start = 0;
    uint32_t mean = 0;
    uint32_t reference = 0;
    uint16_t gain = 0;
    int smooth = 0;
    uint16_t gain_min = 0;
    uint16_t gain_max = 0;
    uint16_t target = 0;
    uint16_t result = 0;
    bool range = false;
    bool cancelled = false;
    int64_t write_edge() const { return start + kLedUpdateLag; }
};

// A GAIN value and the edge from which it stands, by a host write or an update
struct GainChange {
    int64_t edge = 0;
    uint16_t gain = kGainOne;
    bool update = false;
};

// Block of one channel: the first good event's TOTAL and each one after it
struct LedBlock {
    int64_t first_edge = 0;
    int avg = 0;
    std::vector<int32_t> totals;
};

struct LedChannel {
    uint32_t reference = 0;
    uint32_t mean = 0;
    uint16_t miss = 0;
    uint16_t busy = 0;
    uint16_t outlier = 0;
    uint16_t run = 0;
    int64_t sum = 0;
    int count = 0;
    int block_avg = 0;
    bool pending = false;
    bool miss_alarm = false;
    bool range_alarm = false;
    std::vector<GainChange> gains{GainChange{}};
    // Every completed block's mean, in order, with the edge of the event that ended it
    std::vector<std::pair<int64_t, uint32_t>> means;
    uint16_t gain() const { return gains.back().gain; }
};

class LedModel {
  public:
    void reset();

    // Edge n, before the channels take index n: the periodic fire, the engine's start and write
    void begin_edge(int64_t n, uint64_t time);
    // After the channels took index n, with the channels inside an event at n
    void end_edge(int64_t n, uint16_t inside);

    // A register access that completes at an edge; false where the design answers PSLVERR.
    // run and slot_held are CTRL.RUN and whether any slot is held, for the SCALE refusal.
    bool write(int64_t edge, uint32_t address, uint32_t data, bool run, bool slot_held, uint64_t time);
    bool read(uint32_t address, uint32_t& data) const;
    static bool in_region(uint32_t address) { return address >= 0x06000u && address <= 0x06FFFu; }

    // The fire whose window holds index t on the channel, or nullptr
    const LedFire* window_fire(int channel, int64_t t) const;
    bool led_trigger(int channel, int64_t t) const { return window_fire(channel, t) != nullptr; }
    // GAIN of a channel as it stands after an edge
    uint16_t gain_after(int channel, int64_t edge) const;
    // led_fire as sampled at an edge
    bool fire_level(int64_t edge) const;
    // Window indices of masked channels from an index on, for the live and dead counts
    bool dead_index(int channel, int64_t index) const;

    // A trigger of sample t, seen at edge t + 1
    void trigger(int channel, int64_t t);
    // An event at its admission, in close order; the design admits it somewhere from its close
    // to a few cycles after the model's emit edge
    void admit(const Event& event, int64_t close, int64_t emit);

    const LedSettings& settings() const { return settings_; }
    const LedChannel& channel(int c) const { return channel_[c]; }
    const std::vector<LedFire>& fires() const { return fires_; }
    const std::vector<LedUpdate>& updates() const { return updates_; }
    uint32_t fire_count() const { return fire_count_; }
    uint64_t fire_time() const { return fire_time_; }
    uint16_t pending() const;
    bool update_in_flight() const { return engine_busy_; }
    uint16_t alarm_miss() const;
    uint16_t alarm_range() const;
    bool alarm() const { return alarm_miss() != 0 || alarm_range() != 0; }
    int64_t last_fire() const { return last_fire_; }
    // Edge of the next periodic fire while ENABLE is set, else INT64_MAX
    int64_t next_fire() const {
        return settings_.enable ? std::max(last_fire_, period_from_) + int64_t(settings_.period) : INT64_MAX;
    }
    // Whether anything of the unit was touched since reset; the end checks read the page only then
    bool touched() const { return touched_; }
    // Tracking register writes close to an LED event's admission, whose order the model cannot know
    uint64_t ambiguous() const { return ambiguous_; }
    // LED events, with the later ones of a fire that tracking leaves to the rate unit
    uint64_t led_events() const { return led_events_; }

  private:
    template <typename Flag>
    uint16_t channel_bits(Flag flag) const;
    void fire(int64_t edge, uint64_t time, bool command);
    void decide(LedFire& fire);
    void extend_run(int c);
    void set_gain(int c, int64_t edge, uint16_t gain, bool update);
    void start_update(int64_t edge);
    void cancel_update(int64_t edge);
    void note_tracking_write(int64_t edge);

    LedSettings settings_;
    LedChannel channel_[kLedChannels];
    std::vector<LedFire> fires_;
    std::vector<LedUpdate> updates_;
    uint32_t fire_count_ = 0;
    uint64_t fire_time_ = 0;
    int64_t last_fire_ = INT64_MIN / 2;
    int64_t period_from_ = INT64_MIN / 2;
    bool engine_busy_ = false;
    int64_t engine_idle_from_ = 0;
    size_t next_decision_ = 0;
    bool touched_ = false;
    uint64_t ambiguous_ = 0;
    uint64_t led_events_ = 0;
    bool range_before_ = false;
    // Edges from an LED event's close to its latest admission
    std::vector<std::pair<int64_t, int64_t>> admissions_;
};

}  // namespace kp
