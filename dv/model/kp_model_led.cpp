// Reference LED pulser, LED windows, channel gains and gain tracking
#include "kp_model_led.h"

#include <algorithm>

#include "kp_model.h"

namespace kp {

namespace {

uint16_t saturating_add(uint16_t value) { return value == 0xFFFF ? value : uint16_t(value + 1); }

// Slack around an admission within which a tracking register write makes the order unknown
constexpr int64_t kAdmissionSlack = 64;

}  // namespace

// Update arithmetic

uint16_t led_target(uint32_t mean, uint32_t reference) {
    const uint64_t limit = uint64_t(reference) << kGainFraction;
    uint32_t g = 0;
    for (int bit = 15; bit >= 0; bit--) {
        const uint32_t trial = g | 1u << bit;
        if (uint64_t(mean) * trial <= limit) g = trial;
    }
    return uint16_t(g);
}

int32_t led_step(int32_t difference, int smooth) {
    if (smooth == 0) return difference;
    const int32_t half = 1 << (smooth - 1);
    const int32_t sum = difference + half;
    return sum >= 0 ? sum >> smooth : -((-sum + (1 << smooth) - 1) >> smooth);
}

uint16_t led_new_gain(uint16_t gain, uint16_t target, int smooth, uint16_t gain_min, uint16_t gain_max) {
    const int32_t moved = int32_t(gain) + led_step(int32_t(target) - int32_t(gain), smooth);
    return uint16_t(std::max<int32_t>(gain_min, std::min<int32_t>(moved, gain_max)));
}

bool led_out_of_range(uint16_t target, uint16_t gain_min, uint16_t gain_max) {
    return target < gain_min || target > gain_max;
}

int32_t scale_feature(int32_t value, uint16_t gain, bool peak) {
    const int64_t product = int64_t(value) * gain;
    const int64_t scaled = product >= 0 ? product >> kGainFraction
                                        : -((-product + (int64_t{1} << kGainFraction) - 1) >> kGainFraction);
    const int64_t low = peak ? -(int64_t{1} << 20) : INT32_MIN;
    const int64_t high = peak ? (int64_t{1} << 20) - 1 : INT32_MAX;
    return int32_t(std::clamp(scaled, low, high));
}

bool feature_scales(int feature) { return feature <= 5 || feature == 8 || feature == 9; }

// Unit

void LedModel::reset() {
    *this = LedModel();
    for (LedChannel& c : channel_)
        c.gains.assign(1, GainChange{INT64_MIN / 2, kGainOne, false});
}

void LedModel::set_gain(int c, int64_t edge, uint16_t gain, bool update) {
    channel_[c].gains.push_back(GainChange{edge, gain, update});
}

uint16_t LedModel::gain_after(int c, int64_t edge) const {
    const std::vector<GainChange>& gains = channel_[c].gains;
    for (size_t i = gains.size(); i-- > 0;)
        if (gains[i].edge <= edge) return gains[i].gain;
    return kGainOne;
}

template <typename Flag>
uint16_t LedModel::channel_bits(Flag flag) const {
    uint16_t bits = 0;
    for (int c = 0; c < kLedChannels; c++)
        bits |= uint16_t(flag(channel_[c]) << c);
    return bits;
}

uint16_t LedModel::pending() const {
    return channel_bits([](const LedChannel& ch) { return ch.pending; });
}

uint16_t LedModel::alarm_miss() const {
    return channel_bits([](const LedChannel& ch) { return ch.miss_alarm; });
}

uint16_t LedModel::alarm_range() const {
    return channel_bits([](const LedChannel& ch) { return ch.range_alarm; });
}

// Fires

// A periodic fire and a command at one edge are one fire
void LedModel::fire(int64_t edge, uint64_t time, bool command) {
    if (!fires_.empty() && fires_.back().edge == edge) {
        fires_.back().command |= command;
        return;
    }
    LedFire f;
    f.edge = edge;
    f.time = time & ((uint64_t{1} << 48) - 1);
    f.command = command;
    f.width = settings_.width;
    f.delay = settings_.delay;
    f.window = settings_.window;
    f.mask = settings_.mask;
    fires_.push_back(f);
    fire_count_++;
    fire_time_ = f.time;
    last_fire_ = edge;
}

bool LedModel::fire_level(int64_t edge) const {
    for (size_t i = fires_.size(); i-- > 0;) {
        const LedFire& f = fires_[i];
        if (f.edge >= edge) continue;
        return edge <= f.edge + f.width;
    }
    return false;
}

const LedFire* LedModel::window_fire(int channel, int64_t t) const {
    for (size_t i = fires_.size(); i-- > 0;) {
        const LedFire& f = fires_[i];
        if (f.edge > t) continue;
        return f.covers(channel, t) ? &f : nullptr;
    }
    return nullptr;
}

bool LedModel::dead_index(int channel, int64_t index) const { return window_fire(channel, index) != nullptr; }

void LedModel::trigger(int channel, int64_t t) {
    for (size_t i = fires_.size(); i-- > 0;) {
        LedFire& f = fires_[i];
        if (f.edge > t) continue;
        if (f.covers(channel, t)) f.triggered |= uint16_t(1u << channel);
        return;
    }
}

// Edges

void LedModel::begin_edge(int64_t n, uint64_t time) {
    // Update write
    if (engine_busy_ && updates_.back().write_edge() == n) {
        const LedUpdate& u = updates_.back();
        range_before_ = channel_[u.channel].range_alarm;
        set_gain(u.channel, n, u.result, true);
        if (u.range) channel_[u.channel].range_alarm = true;
        engine_busy_ = false;
        engine_idle_from_ = n + 1;
    }

    // Misses and busy fires of the windows that ended
    while (next_decision_ < fires_.size() && fires_[next_decision_].decide_edge() <= n) {
        decide(fires_[next_decision_]);
        next_decision_++;
    }

    // Periodic fire, restarted by every fire and by ENABLE rising
    if (settings_.enable && n - std::max(last_fire_, period_from_) >= int64_t(settings_.period)) fire(n, time, false);

    start_update(n);
}

void LedModel::end_edge(int64_t n, uint16_t inside) {
    for (size_t i = fires_.size(); i-- > 0;) {
        LedFire& f = fires_[i];
        if (f.edge > n) continue;
        if (n >= f.first() && n <= f.last()) f.inside |= uint16_t(inside & f.mask);
        break;
    }
}

void LedModel::decide(LedFire& f) {
    f.decided = true;
    for (int c = 0; c < kLedChannels; c++) {
        const uint16_t bit = uint16_t(1u << c);
        if (!(f.mask & bit) || (f.triggered & bit)) continue;
        if (f.inside & bit) {
            f.busy |= bit;
            channel_[c].busy = saturating_add(channel_[c].busy);
        } else {
            f.missed |= bit;
            channel_[c].miss = saturating_add(channel_[c].miss);
            extend_run(c);
        }
    }
}

// A run that reaches the limit raises MISS, which drops the block and the pending update
void LedModel::extend_run(int c) {
    LedChannel& ch = channel_[c];
    ch.run = saturating_add(ch.run);
    if (settings_.miss_limit == 0 || ch.run < settings_.miss_limit) return;
    ch.miss_alarm = true;
    ch.sum = 0;
    ch.count = 0;
    ch.pending = false;
}

// Tracking

void LedModel::admit(const Event& event, int64_t close, int64_t emit) {
    if (!event.led) return;
    led_events_++;
    admissions_.emplace_back(close, emit + kAdmissionSlack);
    const int c = event.channel;
    const uint16_t bit = uint16_t(1u << c);
    LedFire* f = nullptr;
    for (size_t i = fires_.size(); i-- > 0 && f == nullptr;)
        if (fires_[i].edge <= event.t) f = fires_[i].covers(c, event.t) ? &fires_[i] : nullptr;
    if (f == nullptr || (f->seen & bit)) return;
    f->seen |= bit;

    LedChannel& ch = channel_[c];
    const int32_t total = event.raw[0];
    const bool clean = (event.reasons & kLedReasonMask) == 0 && !event.recovered();
    const bool in_band = total >= settings_.low && total <= settings_.high;
    if (!clean || !in_band) {
        if (clean) {
            f->outlier |= bit;
            ch.outlier = saturating_add(ch.outlier);
        }
        extend_run(c);
        return;
    }

    f->good |= bit;
    ch.run = 0;
    if (ch.miss_alarm) return;
    if (ch.count == 0) ch.block_avg = settings_.avg;
    ch.sum += total;
    ch.count++;
    if (ch.count < (1 << ch.block_avg)) return;
    ch.mean = uint32_t(ch.sum >> ch.block_avg);
    ch.means.emplace_back(emit, ch.mean);
    ch.sum = 0;
    ch.count = 0;
    if (settings_.track && ch.reference != 0) ch.pending = true;
}

// Lowest pending channel, with its operands as they stood after the edge before
void LedModel::start_update(int64_t n) {
    if (engine_busy_ || n < engine_idle_from_ || n < last_fire_ + kLedServiceLag) return;
    int c = 0;
    while (c < kLedChannels && !channel_[c].pending)
        c++;
    if (c == kLedChannels) return;

    LedChannel& ch = channel_[c];
    ch.pending = false;
    LedUpdate u;
    u.channel = c;
    u.start = n;
    u.mean = ch.mean;
    u.reference = ch.reference;
    u.gain = ch.gain();
    u.smooth = settings_.smooth;
    u.gain_min = settings_.gain_min;
    u.gain_max = settings_.gain_max;
    u.target = led_target(u.mean, u.reference);
    u.result = led_new_gain(u.gain, u.target, u.smooth, u.gain_min, u.gain_max);
    u.range = led_out_of_range(u.target, u.gain_min, u.gain_max);
    updates_.push_back(u);
    engine_busy_ = true;
}

// TRACK cleared at edge w: no update starts at w or writes at w or later. The model took the
// edge before the write, so an update that started or wrote at w is taken back here.
void LedModel::cancel_update(int64_t w) {
    for (LedChannel& ch : channel_)
        ch.pending = false;
    if (updates_.empty()) return;
    LedUpdate& u = updates_.back();
    if (u.cancelled || u.write_edge() < w) return;
    if (u.start == w) {
        updates_.pop_back();
        engine_busy_ = false;
        engine_idle_from_ = w + 1;
        return;
    }
    if (u.write_edge() == w && !engine_busy_) {
        LedChannel& ch = channel_[u.channel];
        if (!ch.gains.empty() && ch.gains.back().edge == w && ch.gains.back().update) ch.gains.pop_back();
        ch.range_alarm = range_before_;
    }
    u.cancelled = true;
    engine_busy_ = false;
    engine_idle_from_ = w + 1;
}

void LedModel::note_tracking_write(int64_t edge) {
    for (const auto& window : admissions_)
        if (edge >= window.first && edge <= window.second) {
            ambiguous_++;
            return;
        }
}

// Registers

bool LedModel::write(int64_t edge, uint32_t address, uint32_t data, bool run, bool slot_held, uint64_t time) {
    if (!in_region(address) || address > 0x062FFu) return false;
    touched_ = true;
    LedSettings& s = settings_;
    if (address >= 0x06100u) {
        const int c = int((address - 0x06100u) >> 5);
        LedChannel& ch = channel_[c];
        switch (address & 0x1F) {
        case 0x00:
            if (s.track) return false;
            set_gain(c, edge, uint16_t(data), false);
            return true;
        case 0x04:
            note_tracking_write(edge);
            ch.reference = data;
            return true;
        default:
            return true;
        }
    }

    switch (address) {
    case 0x06000: {
        const bool enable = data & 1, track = (data >> 1) & 1, scale = (data >> 2) & 1;
        if (scale != s.scale && (run || slot_held)) return false;
        note_tracking_write(edge);
        if (enable && !s.enable) period_from_ = edge;
        if (!track && s.track) cancel_update(edge);
        s.enable = enable;
        s.track = track;
        s.scale = scale;
        return true;
    }
    case 0x06004:
        if (!(data & 1)) return true;
        if (edge != last_fire_ && edge - last_fire_ < kLedMinGap) return false;
        fire(edge, time, true);
        return true;
    case 0x06008:
        if (data < kLedMinPeriod) return false;
        s.period = data;
        return true;
    case 0x0600C:
        if ((data & 0xFF) == 0) return false;
        s.width = int(data & 0xFF);
        return true;
    case 0x06010:
        s.delay = int(data & 0x7FF);
        return true;
    case 0x06014:
        if ((data & 0xFF) == 0) return false;
        s.window = int(data & 0xFF);
        return true;
    case 0x06018:
        s.mask = uint16_t(data);
        return true;
    case 0x0601C:
        if ((data & 0xF) > kLedAvgMax) return false;
        note_tracking_write(edge);
        s.avg = int(data & 0xF);
        return true;
    case 0x06020:
        s.smooth = int(data & 7);
        return true;
    case 0x06024:
        note_tracking_write(edge);
        s.low = int32_t(data);
        return true;
    case 0x06028:
        note_tracking_write(edge);
        s.high = int32_t(data);
        return true;
    case 0x0602C:
        s.gain_min = uint16_t(data);
        return true;
    case 0x06030:
        s.gain_max = uint16_t(data);
        return true;
    case 0x06034:
        note_tracking_write(edge);
        s.miss_limit = uint16_t(data);
        return true;
    case 0x06044:
        note_tracking_write(edge);
        for (int c = 0; c < kLedChannels; c++)
            if ((data >> c) & 1) {
                channel_[c].miss_alarm = false;
                channel_[c].run = 0;
            }
        return true;
    case 0x06048:
        for (int c = 0; c < kLedChannels; c++)
            if ((data >> c) & 1) channel_[c].range_alarm = false;
        return true;
    default:
        return true;
    }
}

bool LedModel::read(uint32_t address, uint32_t& data) const {
    data = 0;
    if (!in_region(address) || address > 0x062FFu) return false;
    const LedSettings& s = settings_;
    if (address >= 0x06100u) {
        const LedChannel& ch = channel_[(address - 0x06100u) >> 5];
        const uint32_t words[8] = {ch.gain(), ch.reference, ch.mean, ch.miss, ch.busy, ch.outlier, ch.run,
                                   uint32_t(ch.count)};
        data = words[(address & 0x1F) >> 2];
        return true;
    }
    switch (address) {
    case 0x06000: data = uint32_t(s.enable) | uint32_t(s.track) << 1 | uint32_t(s.scale) << 2; break;
    case 0x06008: data = s.period; break;
    case 0x0600C: data = uint32_t(s.width); break;
    case 0x06010: data = uint32_t(s.delay); break;
    case 0x06014: data = uint32_t(s.window); break;
    case 0x06018: data = s.mask; break;
    case 0x0601C: data = uint32_t(s.avg); break;
    case 0x06020: data = uint32_t(s.smooth); break;
    case 0x06024: data = uint32_t(s.low); break;
    case 0x06028: data = uint32_t(s.high); break;
    case 0x0602C: data = s.gain_min; break;
    case 0x06030: data = s.gain_max; break;
    case 0x06034: data = s.miss_limit; break;
    case 0x06038: data = fire_count_; break;
    case 0x0603C: data = uint32_t(fire_time_); break;
    case 0x06040: data = uint32_t(fire_time_ >> 32) & 0xFFFF; break;
    case 0x06044: data = alarm_miss(); break;
    case 0x06048: data = alarm_range(); break;
    case 0x0604C: data = pending() | uint32_t(engine_busy_) << 16; break;
    default: break;
    }
    return true;
}

}  // namespace kp
