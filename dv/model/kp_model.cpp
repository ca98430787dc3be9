// Transaction-level reference model of kp_top
#include "kp_model.h"

#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdlib>

namespace kp {

namespace {

int sign_extend(uint32_t value, int width) {
    const uint32_t sign = 1u << (width - 1);
    value &= (sign << 1) - 1;
    return int((value ^ sign) - sign);
}

Gate decode_gate(uint32_t word) { return Gate{sign_extend(word, 12), sign_extend(word >> 16, 12), (word >> 31) != 0}; }

uint32_t bits(uint32_t word, int lsb, int width) { return (word >> lsb) & ((1u << width) - 1); }

int64_t floor_shift(int64_t value, int shift) {
    return value >= 0 ? value >> shift : -((-value + (int64_t{1} << shift) - 1) >> shift);
}

int32_t clamp32(int64_t value) { return int32_t(std::clamp<int64_t>(value, INT32_MIN, INT32_MAX)); }

}  // namespace

// Configuration

ChannelConfig ChannelConfig::decode(const uint32_t words[kConfigWords]) {
    ChannelConfig config;
    config.enable = words[0] & 1;
    config.paddle = (words[0] >> 1) & 1;
    config.capture = (words[0] >> 2) & 1;
    config.bl_log2 = int(bits(words[0], 4, 4));
    config.tail_sel = int(bits(words[0], 8, 2));
    config.tail_guard = int(bits(words[0], 16, 10));
    config.arm_thr = int(bits(words[1], 0, 14));
    config.freeze_timeout = int(bits(words[1], 16, 12));
    config.cfd_fraction = int(bits(words[2], 0, 6));
    config.cfd_delay = int(bits(words[2], 8, 5)) + 1;
    config.arm_timeout = int(bits(words[3], 0, 10));
    config.holdoff = int(bits(words[3], 16, 11));
    for (int g = 0; g < 5; g++)
        config.gate[g] = decode_gate(words[4 + g]);
    config.peak = decode_gate(words[9]);
    config.tot_thr = int(bits(words[10], 0, 14));
    config.pu_pre = int(bits(words[11], 0, 8));
    config.pu_post = int(bits(words[11], 8, 8));
    config.pu_thr = int(bits(words[11], 16, 14));
    config.drift_dist = int(bits(words[12], 0, 16));
    config.drift_slope = int(bits(words[12], 16, 16));
    config.bl_ref = sign_extend(words[13], 20);
    config.bl_ref_capture = words[13] >> 31;
    config.shift_limit = int(bits(words[14], 0, 16));
    config.ovr_run_limit = int(bits(words[15], 0, 8));
    config.stuck_window = int(bits(words[15], 8, 16));
    config.step_arm = (words[1] >> kStepArmBit) & 1;
    config.freeze_half = (words[1] >> kFreezeHalfBit) & 1;
    config.noise_bits = int(bits(words[15], 24, 2));
    config.recover = words[16] & 1;
    config.cut_back = int(bits(words[16], 4, 4));
    config.fit_log2 = int(bits(words[16], 8, 3));
    config.recover_min = int(bits(words[16], 16, 10));
    config.recover_margin = int(bits(words[17], 0, 14));
    config.fraction[0] = bits(words[18], 0, 16);
    config.fraction[1] = bits(words[18], 16, 16);
    config.fraction[2] = bits(words[19], 0, 16);
    config.decay3 = bits(words[19], 16, 16);
    config.check_margin = int(bits(words[20], 0, 14));
    config.decay32 = bits(words[20], 16, 16);
    config.fit_record = (words[0] >> kFitRecordBit) & 1;
    return config;
}

FitSetting FitSetting::decode(uint32_t word) {
    return FitSetting{(word >> 31) != 0, sign_extend(word, 12), int(bits(word, 16, 8))};
}

bool FitSetting::accepted(uint32_t word) {
    const FitSetting fit = decode(word);
    if (fit.start < -64 || fit.start > 1023 || fit.length > kFitEntries) return false;
    return !fit.on || (fit.length > 0 && fit.end() <= 1023);
}

// Offsets in -64..1023, and an enabled window must not end before it starts
bool ChannelConfig::gate_word_accepted(uint32_t word) {
    const Gate gate = decode_gate(word);
    const bool in_range = gate.start >= -64 && gate.start <= 1023 && gate.end >= -64 && gate.end <= 1023;
    return in_range && !(gate.on && gate.end < gate.start);
}

int ChannelConfig::close_offset() const {
    int end = INT_MIN;
    for (const Gate& g : gate)
        if (g.enabled()) end = std::max(end, g.end);
    if (peak.enabled()) end = std::max(end, peak.end);
    if (fit.on) end = std::max(end, fit.end() + kFitCloseLag);
    return end == INT_MIN ? 0 : end;
}

int ChannelConfig::end_offset() const {
    const bool any = last_gate_end() != INT_MIN || peak.enabled() || fit.on;
    return any ? close_offset() : -64;
}

// Elast is Eclose without the fit. With it, the window's end counts without the 24 samples.
int ChannelConfig::last_offset() const {
    if (!fit.on) return close_offset();
    int end = fit.end();
    for (const Gate& g : gate)
        if (g.enabled()) end = std::max(end, g.end);
    if (peak.enabled()) end = std::max(end, peak.end);
    return end;
}

int ChannelConfig::span_first() const {
    const int start = first_gate_start();
    return fit.on ? std::min(start, fit.start) : start;
}

int ChannelConfig::span_last() const {
    const int end = last_gate_end();
    return fit.on ? std::max(end, fit.end()) : end;
}

// The drift slope scales with the gates' span alone, whatever the fit window
int ChannelConfig::gate_span_length() const {
    const int end = last_gate_end();
    return end == INT_MIN ? 0 : end - first_gate_start() + 1;
}

int ChannelConfig::last_gate_end() const {
    int end = INT_MIN;
    for (const Gate& g : gate)
        if (g.enabled()) end = std::max(end, g.end);
    return end;
}

int ChannelConfig::first_gate_start() const {
    int start = INT_MAX;
    for (const Gate& g : gate)
        if (g.enabled()) start = std::min(start, g.start);
    return start;
}

// Slot release
//
// A slot falls due at edge max(A + 4, K + 5). Of the edges that make up K, only the coincidence
// result's (t + W + 12) is exact. The specification counts PU_POST, SHIFT and the class from the
// close or from the edge the span's last sample is integrated, lags it fixes without giving, and
// places admission A only within 40 edges of the close. The model therefore bounds the close, A,
// PU_POST, SHIFT and the class, and knows the due edge only when the coincidence result surely comes
// last. The close comes more than 31 edges after index t + E (section Input faults) and at most 81
// after t + Eclose, since the integrators take index k in cycle k + 75 (design description, section
// Pile-up recovery) and the close follows five cycles after the integration. The class is taken as
// known within 104 edges of the close, the largest entry of the latency table (eight closes, five
// tests after close), which the model does not check for larger bursts.
constexpr int kCloseLagMax = 81;
constexpr int kCloseAfterSpan = 32;
constexpr int kAdmitLagMax = 40;
constexpr int kClassLagMax = 104;
constexpr int kCoincDue = 17;

int slot_release_bound(const ChannelConfig& config) {
    const int pileup = std::max(kShiftSamples + kShiftGuard, config.pu_post + 1);
    return kCloseLagMax + std::max({kAdmitLagMax + 4, pileup, kClassLagMax + 5});
}

// Recovery fractions and substitute stream

RecoveryFit recovery_fit(double decay, int fit_log2) {
    const double rate = std::exp(-1.0 / decay);
    const double centre = ((1 << fit_log2) + 1) / 2.0;
    auto fraction = [](double value) { return uint32_t(std::min(65535.0, std::round(65536.0 * value))); };
    RecoveryFit fit{};
    for (int j = 0; j < 3; j++)
        fit.fraction[j] = fraction(std::pow(rate, centre + j));
    fit.decay3 = fraction(std::pow(rate, 3));
    fit.decay32 = fraction(std::pow(rate, 32));
    return fit;
}

int32_t predicted_level(int32_t check_level, uint32_t decay32) {
    return int32_t(floor_shift(int64_t(check_level) * decay32, 16));
}

std::vector<int32_t> substitute_stream(int32_t level, const uint32_t fraction[3], uint32_t decay3, int64_t count) {
    std::vector<int32_t> z(size_t(std::max<int64_t>(count, 0)));
    for (size_t j = 0; j < z.size(); j++)
        z[j] = int32_t(j < 3 ? floor_shift(int64_t(level) * fraction[j], 16)
                             : floor_shift(int64_t(z[j - 3]) * decay3, 16));
    return z;
}

// Template fit

FitResult fit_window(const int32_t* samples, const uint32_t* words, int length) {
    FitResult fit;
    for (int i = 0; i < length; i++) {
        const int64_t y = samples[i];
        fit.c1 += y * int16_t(words[i] & 0xFFFF);
        fit.c2 += y * int16_t(words[i] >> 16);
        fit.energy += y * y;
    }

    // One shift for both sums, so that each fits 26 bits
    auto fits = [](int64_t value) { return value >= -(int64_t{1} << 25) && value < (int64_t{1} << 25); };
    while (!fits(floor_shift(fit.c1, fit.shift)) || !fits(floor_shift(fit.c2, fit.shift)))
        fit.shift++;
    const __int128 c1 = floor_shift(fit.c1, fit.shift);
    const __int128 c2 = floor_shift(fit.c2, fit.shift);
    const __int128 projected = ((c1 * c1 + c2 * c2) << (2 * fit.shift)) >> 30;
    fit.residual = int64_t(__int128(fit.energy) - projected);

    fit.feature[0] = clamp32(floor_shift(fit.c1, 8));
    fit.feature[1] = clamp32(floor_shift(fit.c2, 8));
    fit.feature[2] = clamp32(fit.energy >> 16);
    fit.feature[3] = clamp32(floor_shift(fit.residual, 16));
    return fit;
}

// Record

void Event::encode(uint32_t record[kRecordWords], uint32_t sequence) const {
    const uint64_t stamp = timestamp & ((uint64_t{1} << 48) - 1);
    record[0] = uint32_t(stamp);
    record[1] = uint32_t(stamp >> 32) | uint32_t(fine & 0x3F) << 16 | uint32_t(channel & 0xF) << 22 |
                uint32_t(cls & 3) << 26 | uint32_t(bank & 1) << 28 | uint32_t(captured) << 29 |
                uint32_t(veto) << 30 | uint32_t(pu_post) << 31;
    record[2] = uint32_t(feature[0]);
    record[3] = uint32_t(short_field());
    record[4] = uint32_t(tail_field());
    record[5] = (uint32_t(feature[5]) & 0x1FFFFF) | (uint32_t(feature[6]) & 0x7FF) << 21;
    record[6] = (uint32_t(feature[7]) & 0x7FF) | uint32_t(mult & 0x1F) << 11 | uint32_t(reasons & 0xFFF) << 16 |
                (uint32_t(shift) & 0xF) << 28;
    record[7] = (uint32_t(shift) >> 4 & 0xFFF) | uint32_t(recovered()) << 12 | uint32_t(fit_record) << 13 |
                uint32_t(led) << 14 | (sequence & 0xFFFF) << 16;
}

// Channel

void ChannelModel::reset(int channel, const BuildOptions& build) {
    *this = ChannelModel();
    channel_ = channel;
    build_ = build;
    shadow[0] = 0x40;
    config = ChannelConfig::decode(shadow);
    updates_.emplace_back(INT64_MIN / 2, 0);
    std::fill(std::begin(status_first_), std::end(status_first_), INT64_MAX);
    std::fill(std::begin(status_last_), std::end(status_last_), INT64_MIN / 2);
}

// Restorer sums, drift history and stuck windows restart; B keeps its value
void ChannelModel::take_config(int64_t n) {
    config = ChannelConfig::decode(shadow);
    commit_pending = false;
    sum_ = 0;
    count_ = 0;
    updates_.clear();
    updates_.emplace_back(n, baseline);
    update_count_ = 0;
    window_count_ = 0;
    take_index_ = n;
    rearmed_ = true;
    hold_ended_ = true;
    pending_pu_thr_.emplace_back(n + 2, config.pu_thr);
}

// A shadow write completing by edge j + 2 still joins the set taken at j
void ChannelModel::late_shadow_write(int64_t edge) {
    if (edge > take_index_ + 2) return;
    config = ChannelConfig::decode(shadow);
    for (auto& pending : pending_pu_thr_)
        if (pending.first == take_index_ + 2) pending.second = config.pu_thr;
}

void ChannelModel::set_lane_status(int bit, int64_t n) {
    if (status_first_[bit] == INT64_MAX) status_first_[bit] = n;
    status_last_[bit] = n;
}

uint32_t ChannelModel::lane_status(int64_t index) const {
    uint32_t status = 0;
    for (int bit = 0; bit < kLaneStatusBits; bit++)
        if (status_first_[bit] <= index) status |= 1u << bit;
    return status;
}

// A clear at edge e covers what was set by samples before e
void ChannelModel::clear_lane_status(int64_t edge, uint32_t bits) {
    for (int bit = 0; bit < kLaneStatusBits; bit++)
        if ((bits >> bit) & 1) status_first_[bit] = status_last_[bit] >= edge ? status_last_[bit] : INT64_MAX;
}

// Stuck-bit windows, over-range runs and GAP_SEEN on the raw lane
void ChannelModel::lane_detectors(int64_t n, const LaneSample& lane, bool over) {
    if (!lane.valid) {
        set_lane_status(kLaneGapBit, n);
        overrange_run_ = 0;
        return;
    }

    overrange_run_ = lane.overrange ? overrange_run_ + 1 : 0;
    if (config.ovr_run_limit != 0 && overrange_run_ > config.ovr_run_limit)
        set_lane_status(kLaneOverrangeBit, n + kOverrangeLag);

    if (config.stuck_window == 0) return;
    const uint32_t raw = uint32_t(uint16_t(lane.x)) & 0x3FFF;
    if (window_count_ == 0) {
        window_ones_ = window_zeros_ = 0;
        window_min_ = window_max_ = lane.x;
    }
    window_ones_ |= raw;
    window_zeros_ |= ~raw & 0x3FFF;
    window_min_ = std::min(window_min_, int(lane.x));
    window_max_ = std::max(window_max_, int(lane.x));
    if (++window_count_ < config.stuck_window) return;
    if (build_.quiet_window_end && over) return;

    window_count_ = 0;
    const uint32_t changed = window_ones_ & window_zeros_;
    for (int bit = 0; bit <= 12; bit++) {
        const bool constant = !((changed >> bit) & 1);
        const bool higher_changed = (changed >> (bit + 1)) != 0;
        if (constant && (window_max_ - window_min_ > (1 << (bit + 1)) || higher_changed)) {
            set_lane_status(bit, n + kStuckLag);
            if (first_stuck_ < 0) first_stuck_ = n + kStuckLag;
        }
    }
}

// Change of B over its last eight updates in effect at index t, scaled to the span
bool ChannelModel::drift_slope_exceeded(int64_t t, const ChannelConfig& latched) const {
    if (config.drift_slope == 0) return false;
    int last = -1;
    for (int i = 0; i < int(updates_.size()); i++)
        if (i == 0 || updates_[size_t(i)].first <= t) last = i;
    const int count = update_count_ - (int(updates_.size()) - 1 - last);
    if (count < 8 || last < 8) return false;
    const int64_t change = std::llabs(int64_t(updates_[size_t(last)].second) - updates_[size_t(last - 8)].second);
    const int64_t scaled = change * latched.gate_span_length() >> (config.window_log2() + 3);
    return scaled > config.drift_slope;
}

bool ChannelModel::at_or_over(int32_t y) const { return y >= config.arm_level(); }

bool ChannelModel::under_half(int32_t y) const { return y < config.arm_level() / 2; }

// After an event ends, until TAIL_GUARD indices past the re-arm and at most FREEZE_TIMEOUT past the end
bool ChannelModel::tail_hold_on(int64_t n) const {
    if (!build_.tail_hold || hold_ended_ || config.tail_guard == 0 || config.freeze_timeout == 0) return false;
    return n > hold_end_ && n <= hold_end_ + config.freeze_timeout && n < rearm_index_ + config.tail_guard;
}

// An event step-armed before the re-arm leaves the hold's end where it was
void ChannelModel::end_event(int64_t end) {
    event_end_ = end;
    if (arm_chained_) return;
    hold_end_ = end;
    rearm_index_ = INT64_MAX / 2;
    hold_ended_ = false;
}

// A step arm measures the signal from the sample before its arm, so B drops out of the search
int64_t ChannelModel::cfd(int64_t index) const {
    const int64_t reference = arm_reference_ * (64 - int64_t(config.cfd_fraction));
    return 64 * int64_t(y_at(index - config.cfd_delay)) - int64_t(config.cfd_fraction) * y_at(index) - reference;
}

// Slots as they stand at index n
bool ChannelModel::slot_free(int64_t n, bool& uncertain) const {
    uncertain = false;
    for (const Slot& s : slot) {
        if (!s.used || n > s.maybe_until) return true;
        if (n > s.held_until) uncertain = true;
    }
    return false;
}

void ChannelModel::step(int64_t n, const LaneSample& lane, bool run, int active_bank, const BankView banks[2],
                        uint64_t previous_time, const LedModel& led, std::vector<Event>& done) {
    // Commit at the first index outside any event
    bool inside = armed_ || n <= event_end_;
    const bool trigger_travels = n >= last_t_ + 2 && n <= last_t_ + 8;
    if (commit_pending && !inside && !trigger_travels) take_config(n);

    // Baseline in effect and conditioned sample
    while (!pending_baseline_.empty() && pending_baseline_.front().first <= n) {
        baseline = pending_baseline_.front().second;
        pending_baseline_.pop_front();
        updates_.emplace_back(n, baseline);
        update_count_++;
        if (updates_.size() > 12) updates_.pop_front();
    }

    // BL_REF capture as RUN rises
    if (run && !run_before_) captured_baseline_ = baseline;
    run_before_ = run;
    const bool over = lane.valid && at_or_over(64 * int32_t(lane.x) - baseline);
    lane_detectors(n, lane, over);
    Past& now = history_[size_t(n & (kHistory - 1))];
    now.x = lane.x;
    now.valid = lane.valid;
    now.overrange = lane.overrange;
    now.baseline = baseline;
    now.y = lane.valid ? 64 * int32_t(lane.x) - baseline : 0;
    pileup_detector(n, now);

    // Level freeze, from half the threshold with FREEZE_HALF
    const int32_t freeze_level = config.freeze_half ? config.arm_level() / 2 : config.arm_level();
    if (lane.valid && 64 * int32_t(lane.x) - baseline >= freeze_level) last_over_ = n;
    const bool freeze_condition = last_over_ >= n - config.holdoff;
    freeze_run_ = freeze_condition ? freeze_run_ + 1 : 0;
    const bool freeze = config.freeze_timeout > 0 && freeze_condition && freeze_run_ <= config.freeze_timeout;

    // Arm, with the slots seen two cycles on; no arm just after reset, a take or a trigger
    bool uncertain = false;
    const bool has_slot = slot_free(n + 2, uncertain);
    const bool blocked =
        n <= 2 || (n >= take_index_ && n <= take_index_ + 2) || (n >= last_t_ + 2 && n <= last_t_ + 8);

    // Re-armed once the signal is under half the arm threshold after an event
    if (!rearmed_ && !armed_ && n > event_end_ && lane.valid && under_half(now.y)) {
        rearmed_ = true;
        rearm_index_ = n;
    }
    const bool level_ready = rearmed_ || !build_.rearm;
    const bool step_ready = config.step_arm;
    const bool open = config.enable && run && lane.valid && !inside && !blocked && (level_ready || step_ready);
    const bool available = open && has_slot;
    if (open && !has_slot && uncertain) ambiguous++;
    const bool level_arm = level_ready && !at_or_over(y_at(n - 1)) && at_or_over(now.y);
    const bool step_edge = n > 0 && at(n - 1).valid && 64 * (int32_t(lane.x) - at(n - 1).x) >= config.arm_level();
    const bool arm = available && (level_arm || (step_ready && step_edge));
    if (arm) {
        armed_ = true;
        rearmed_ = false;
        arm_index_ = n;
        arm_step_only_ = !level_arm;
        arm_chained_ = !level_ready;
        arm_reference_ = build_.step_cfd && step_ready && step_edge ? y_at(n - 1) : 0;
        inside = true;
    }
    if (available && !arm)
        live++;
    else
        dead++;
    now.arm_state = uint8_t((level_ready ? kArmRearmed : 0) | (available && !arm ? kArmLive : 0) |
                            (step_ready && step_edge ? kArmStep : 0));

    // Trigger or arm timeout
    if (armed_ && cfd(n - 1) < 0 && cfd(n) >= 0) {
        armed_ = false;
        Slot* free_slot = nullptr;
        for (Slot& s : slot)
            if (!s.used || n > s.maybe_until) {
                free_slot = &s;
                break;
            }
        if (free_slot == nullptr) free_slot = &slot[0];

        // The fit window comes with the bank the trigger latches, and only from a valid bank
        const BankView& bank = banks[active_bank];
        ChannelConfig latched = config;
        if (build_.fit && bank.valid && bank.fit != nullptr) {
            const FitSetting fit = FitSetting::decode(bank.fit->setting);
            if (fit.on) latched.fit = fit;
        }

        Event event;
        event.channel = channel_;
        event.arm = arm_index_;
        event.step_only = arm_step_only_;
        event.trigger_edge = n;
        event.t = n - 1;
        event.timestamp = previous_time;
        event.led = led.led_trigger(channel_, event.t);
        event.scale = led.settings().scale;
        event.close = event.t + latched.close_offset() + (event.scale ? kScaleLag : 0);
        event.bank = active_bank;
        event.bank_valid = bank.valid;
        event.tail_sel = config.tail_sel;
        event.fit_record = config.fit_record;
        event.fit = latched.fit;
        event.last_offset = latched.last_offset();
        // Drift is judged on the B in effect for the trigger index t + 1
        event.baseline = baseline;
        const int32_t reference = config.bl_ref_capture ? captured_baseline_ : config.bl_ref;
        event.drift_distance = config.drift_dist != 0 && std::llabs(int64_t(baseline) - reference) > config.drift_dist;
        event.drift_slope = drift_slope_exceeded(n, latched);
        for (int bit = 0; bit <= 12; bit++)
            if (status_first_[bit] <= n) event.reasons |= 1u << kStuck;
        const int64_t s0 = cfd(event.t);
        const int64_t s1 = cfd(n);
        for (int f = 63; f >= 0; f--)
            if (64 * s0 + f * (s1 - s0) < 0) {
                event.fine = f;
                break;
            }
        event.pu_off = config.pu_thr == 0;
        for (int64_t j = arm_index_ - kGuard; j < arm_index_; j++)
            if (j >= 0) event.frozen_before_arm |= at(j).busy;
        const int late = std::max({kShiftSamples + kShiftGuard, config.pu_post,
                                   build_.stuck_hold && config.noise_bits ? kHoldWindow - 1 : 0});
        const int late_end = latched.span_last() == INT_MIN ? 0 : latched.span_last() + late;
        const int64_t emit = std::max(event.t + std::max(latched.close_offset(), late_end), event.close);
        open_.push_back(Open{event, latched, false, emit, {}});

        // Weights of the event's phase, which cannot change while the slot holds the bank
        if (latched.fit.on) {
            const int phase = event.fine >> 4;
            std::vector<uint32_t>& weights = open_.back().weights;
            for (int i = 0; i < latched.fit.length; i++) {
                weights.push_back(bank.fit->weight[phase][i]);
                open_.back().event.fit_unknown |= !bank.fit->known[phase][i];
            }
        }

        // Due edges without the coincidence result, which the block model adds
        int64_t first = std::max(event.close + 1, n + 5);
        const int span_last = latched.span_last();
        if (span_last != INT_MIN && !event.pu_off) {
            const int64_t integrated = event.t + 2 * int64_t(span_last) - latched.close_offset() + kCloseAfterSpan - 5 -
                                       (event.scale ? kScaleLag : 0);
            first = std::max(first, integrated + std::max(kShiftSamples + kShiftGuard, latched.pu_post + 1) + 5);
        }
        free_slot->used = true;
        free_slot->bank = active_bank;
        free_slot->t = event.t;
        free_slot->own_first = first;
        free_slot->own_last = std::max(first, event.close + slot_release_bound(latched));
        free_slot->due_first = free_slot->own_first;
        free_slot->due_last = free_slot->own_last;
        free_slot->held_until = free_slot->due_first - 1;
        free_slot->maybe_until = free_slot->due_last + kFreeQueue - 1;
        end_event(std::max(event.t + config.holdoff, event.t + latched.end_offset() + 65));
        last_trigger_edge = n;
        last_t_ = event.t;
        triggers++;
    } else if (armed_ && n >= arm_index_ + std::max(config.arm_timeout, 1)) {
        armed_ = false;
        end_event(n);
    }

    // Baseline restorer
    now.busy = uint8_t((lane.valid ? 0 : kBusyInvalid) | (inside || armed_ ? kBusyEvent : 0) | (freeze ? kBusyFreeze : 0) |
                       (tail_hold_on(n) ? kBusyTail : 0));
    if (now.busy) last_busy_ = n;
    const int64_t candidate = n - kGuard;
    if (candidate >= 0 && last_busy_ < candidate) {
        sum_ += at(candidate).x;
        count_++;
        const int log2 = config.window_log2();
        if (count_ == (1 << log2)) {
            const int64_t scaled = sum_ * 64;
            const int64_t floor_div = scaled >= 0 ? scaled >> log2 : -((-scaled + (1 << log2) - 1) >> log2);
            pending_baseline_.emplace_back(n + kBaselineLag, int32_t(floor_div));
            sum_ = 0;
            count_ = 0;
        }
    }

    // Close and late fields. An event whose close comes before its gain is known is worked out
    // once it is; nothing it reads has changed by then.
    for (Open& entry : open_)
        if (!entry.closed && n >= entry.event.close && n > entry.event.t + kGainLatchLag) {
            close_event(entry.event, entry.config, entry.weights, banks, led);
            entry.closed = true;
        }
    for (size_t i = 0; i < open_.size();) {
        if (open_[i].closed && n >= open_[i].emit) {
            if (stuck_hold_window(open_[i].config, open_[i].event.t)) open_[i].event.reasons |= 1u << kStuck;
            inspect_pileup(open_[i].event, open_[i].config);
            done.push_back(open_[i].event);
            open_.erase(open_.begin() + long(i));
        } else {
            i++;
        }
    }
}

void ChannelModel::close_event(Event& event, const ChannelConfig& config, const std::vector<uint32_t>& weights,
                               const BankView banks[2], const LedModel& led) {
    const int64_t t = event.t;
    uint16_t reasons = 0;

    // A recovered event reads z from its cut on
    event.recovery = recover_event(config, t);
    const bool recovered = event.recovered();
    const int64_t cut = recovered ? event.recovery.cut : INT64_MAX;
    const int64_t substituted = recovered ? t + config.close_offset() - cut + 1 : 0;
    const std::vector<int32_t> z =
        substitute_stream(event.recovery.level, config.fraction, config.decay3, substituted);
    auto sample = [&](int64_t j) { return j >= cut ? z[size_t(j - cut)] : y_at(j); };

    // Integrals and time over threshold
    for (int g = 0; g < 5; g++) {
        const Gate& gate = config.gate[g];
        int64_t sum = 0;
        if (gate.enabled())
            for (int64_t j = t + gate.start; j <= t + gate.end; j++)
                sum += sample(j);
        event.feature[g] = int32_t(sum);
    }
    int tot = 0;
    if (config.gate[0].enabled())
        for (int64_t j = t + config.gate[0].start; j <= t + config.gate[0].end; j++)
            if (sample(j) >= 64 * config.tot_thr) tot++;
    event.feature[7] = tot;

    // Fit over the window on the same stream
    if (config.fit.on) {
        std::vector<int32_t> window(size_t(config.fit.length));
        for (int i = 0; i < config.fit.length; i++)
            window[size_t(i)] = sample(t + config.fit.start + i);
        event.fit_result = fit_window(window.data(), weights.data(), config.fit.length);
        std::copy(std::begin(event.fit_result.feature), std::end(event.fit_result.feature), event.feature + 8);
    }

    // Peak and rise over the last 32 samples of the window
    if (config.peak.enabled()) {
        const int64_t first = t + std::max(config.peak.start, config.peak.end - 31);
        const int64_t last = t + config.peak.end;
        int32_t peak = INT32_MIN;
        int64_t peak_at = first;
        for (int64_t j = first; j <= last; j++)
            if (sample(j) > peak) {
                peak = sample(j);
                peak_at = j;
            }
        if (peak > 0) {
            const int32_t lo = int32_t((int64_t(peak) * 26) >> 8);
            const int32_t hi = int32_t((int64_t(peak) * 230) >> 8);
            int64_t t10 = -1, t90 = -1;
            for (int64_t j = first; j <= peak_at; j++) {
                if (t10 < 0 && sample(j) >= lo) t10 = j;
                if (t90 < 0 && sample(j) >= hi) t90 = j;
            }
            event.feature[5] = peak;
            event.feature[6] = int32_t(t90 - t10);
        }
    }

    // Input faults over the span, or its indices before the cut; indices before 0 count as not valid
    const int first_start = config.span_first();
    const int last_end = config.span_last();
    const int64_t judged = last_end == INT_MIN ? INT64_MIN : std::min(t + last_end, cut - 1);
    if (last_end != INT_MIN)
        for (int64_t j = t + first_start; j <= judged; j++) {
            if (j < 0 || !at(j).valid)
                reasons |= 1u << kGap;
            else if (at(j).overrange)
                reasons |= 1u << kOverrange;
        }
    if ((event.reasons & (1u << kStuck)) || stuck_over_span(config, t, judged) || stuck_inside_span(config, t, judged))
        reasons |= 1u << kStuck;
    if (event.drift_distance || event.drift_slope) reasons |= 1u << kDrift;
    if (event.feature[0] <= 0) reasons |= 1u << kNonPositive;
    for (int g = 2; g < 5; g++)
        if (config.gate[g].enabled() && event.feature[g] < 0) reasons |= 1u << kNegativeTail;
    if (config.paddle) reasons |= 1u << kPaddle;
    event.reasons = reasons;

    // Gain latched at the trigger, applied to the amplitude features after the close-time rules
    std::copy(std::begin(event.feature), std::end(event.feature), event.raw);
    event.gain = event.led ? kGainOne : led.gain_after(channel_, t + kGainLatchLag);
    if (event.scale)
        for (int f = 0; f < kNumFeatures; f++)
            if (feature_scales(f)) event.feature[f] = scale_feature(event.feature[f], event.gain, f == 5);

    // Forest on the bank latched at the trigger
    event.forest = forest_eval(*banks[event.bank].forest, event.feature);
    if (!event.bank_valid) {
        // The design does not evaluate an invalid bank: reject with FOREST and TABLE, and no tree counts a fault
        event.forest.forest_reject = true;
        event.forest.table_fault = true;
        event.forest.table_fault_trees = 0;
    }
    if (!(reasons & kCancelReasons) && !event.led) {
        if (event.forest.forest_reject) event.reasons |= 1u << kForest;
        if (event.forest.table_fault) event.reasons |= 1u << kTable;
    }
}

// Bits with one value over the valid raw samples of the span up to last while the range or a higher bit says
// they should move
uint16_t ChannelModel::stuck_over_span(const ChannelConfig& config, int64_t t, int64_t last) const {
    if (config.span_last() == INT_MIN) return 0;
    uint32_t ones = 0, zeros = 0;
    int low = INT_MAX, high = INT_MIN;
    int fold_rise = INT_MIN;
    int fall = INT_MIN;
    const int64_t first = std::max<int64_t>(0, t + config.span_first());
    for (int64_t j = first; j <= last; j++) {
        const Past& p = at(j);
        if (!p.valid) continue;
        const uint32_t raw = uint32_t(uint16_t(p.x)) & 0x3FFF;
        ones |= raw;
        zeros |= ~raw & 0x3FFF;
        low = std::min(low, int(p.x));
        high = std::max(high, int(p.x));

        // Falls, and rises from more than half the pile-up threshold below the baseline
        const Past& before = at(j - 1);
        if (build_.stuck_fold && config.pu_thr != 0 && j > first && before.valid) {
            fall = std::max(fall, int(before.x) - int(p.x));
            if (before.y < -32 * config.pu_thr) fold_rise = std::max(fold_rise, int(p.x) - int(before.x));
        }
    }
    if (low > high) return 0;
    const uint32_t changed = ones & zeros;
    uint16_t stuck = 0;
    for (int bit = 0; bit <= 12; bit++) {
        const bool constant = !((changed >> bit) & 1);
        const bool higher_changed = (changed >> (bit + 1)) != 0;
        const bool rise_step = fold_rise != INT_MIN && 2 * fold_rise > (1 << bit);
        const bool fall_step = fall != INT_MIN && 2 * fall > (1 << bit);
        if (constant && (high - low > (1 << (bit + 1)) || higher_changed || rise_step || fall_step))
            stuck |= uint16_t(1u << bit);
    }
    return stuck;
}

// A bit that sticks or comes free inside the span, judged on the valid samples without over-range up to last.
// An index outside the span fails every rule that names it.
bool ChannelModel::stuck_inside_span(const ChannelConfig& config, int64_t t, int64_t last) const {
    if (!build_.stuck_inside || config.pu_thr == 0 || config.span_last() == INT_MIN) return false;
    const int threshold = config.pu_thr;
    const int64_t first = std::max<int64_t>(0, t + config.span_first());
    auto judged = [this, first, last](int64_t j) { return j >= first && j <= last && at(j).valid && !at(j).overrange; };
    auto near_baseline = [threshold](int32_t y) { return y >= -32 * threshold && y < 32 * threshold; };

    // Flat group: judged from..to with a range under half the threshold
    auto flat = [this, &judged, threshold](int64_t from, int64_t to, int& low, int& high) {
        low = INT_MAX;
        high = INT_MIN;
        for (int64_t j = from; j <= to; j++) {
            if (!judged(j)) return false;
            low = std::min(low, int(at(j).x));
            high = std::max(high, int(at(j).x));
        }
        return 2 * (high - low) < threshold;
    };

    // Steps between judged neighbours: sudden fall, fall to the baseline, fall and rise between flats, spikes
    for (int64_t j = first + 1; j <= last; j++) {
        if (!judged(j - 1) || !judged(j)) continue;
        const int fall = at(j - 1).x - at(j).x;
        if (fall > threshold && 128 * int64_t(fall) > at(j - 1).y) return true;
        if (8 * fall > 5 * threshold && at(j).y < 32 * threshold) return true;

        int low_eight, high_eight, low_after, high_after;
        const bool flat_eight = flat(j - 8, j - 1, low_eight, high_eight);
        if (8 * fall > 5 * threshold && flat_eight && flat(j, j + 3, low_after, high_after)) return true;
        if (-8 * fall > 5 * threshold && flat_eight && flat(j, j + 15, low_after, high_after)) return true;

        // The four before a spike are the same for every width, and an unjudged middle sample ends the widths
        int low_before, high_before;
        const bool flat_before = flat(j - 4, j - 1, low_before, high_before);
        for (int width = 1; width <= 8 && flat_before && judged(j + width - 1); width++) {
            if (!flat(j + width, j + width + 3, low_after, high_after)) continue;
            const int high = std::max(high_before, high_after);
            const int low = std::min(low_before, low_after);
            bool above = true, below = true;
            for (int64_t m = j; m < j + width; m++) {
                above = above && 8 * (at(m).x - high) > 3 * threshold;
                below = below && 8 * (low - at(m).x) > 3 * threshold;
            }

            // Three or more samples above must not leave the lane higher after them, as a small pulse does
            if (width >= 3 && high_after > high_before) above = false;
            if (above || below) return true;
        }

        if (!judged(j + 1) || !near_baseline(at(j - 1).y) || !near_baseline(at(j + 1).y)) continue;
        const int over_before = at(j).x - at(j - 1).x;
        const int over_after = at(j).x - at(j + 1).x;
        if (8 * over_before > 5 * threshold && 8 * over_after > 5 * threshold) return true;
        if (-8 * over_before > 5 * threshold && -8 * over_after > 5 * threshold) return true;
    }

    // Below the baseline by more than 5/8 of the threshold
    for (int64_t j = first; j <= last; j++)
        if (judged(j) && at(j).y < -40 * threshold) return true;

    // Odd fall, a step 5/8 of the threshold below the steady slope of the eight steps around it
    for (int64_t j = first + 5; j + 4 <= last; j++) {
        bool all_judged = true;
        for (int64_t k = j - 5; k <= j + 4 && all_judged; k++)
            all_judged = judged(k);
        if (!all_judged) continue;
        int low = INT_MAX, high = INT_MIN, sum = 0;
        for (int64_t k = j - 4; k <= j + 4; k++) {
            if (k == j) continue;
            const int step = at(k).x - at(k - 1).x;
            low = std::min(low, step);
            high = std::max(high, step);
            sum += step;
        }
        if (2 * (high - low) < threshold && 8 * (at(j).x - at(j - 1).x) < sum - 5 * threshold) return true;
    }

    // Flat top, eight samples over sixteen thresholds within a quarter threshold of the last
    for (int64_t j = first + 7; j <= last; j++) {
        bool flat_top = true;
        for (int64_t k = 0; k <= 7 && flat_top; k++)
            flat_top = judged(j - k) && at(j - k).y > 1024 * threshold &&
                       4 * std::abs(int(at(j).x) - int(at(j - k).x)) < threshold;
        if (flat_top) return true;
    }

    // Offset start, the judged samples up to t - 5 flat and their mean a quarter threshold off the baseline
    {
        int64_t sum = 0, count = 0;
        int low = INT_MAX, high = INT_MIN;
        for (int64_t j = first; j <= std::min(last, t - 5); j++) {
            if (!judged(j)) continue;
            sum += at(j).y;
            count++;
            low = std::min(low, int(at(j).x));
            high = std::max(high, int(at(j).x));
        }
        if (count > 0 && 2 * (high - low) < threshold &&
            (sum > 16 * count * threshold || sum < -16 * count * threshold))
            return true;
    }

    // Offset before the pulse, t - 7 to t - 5 flat and their mean a quarter threshold off the baseline
    {
        int low, high;
        if (flat(t - 7, t - 5, low, high)) {
            const int64_t sum = int64_t(at(t - 7).y) + at(t - 6).y + at(t - 5).y;
            if (sum > 48 * threshold || sum < -48 * threshold) return true;
        }
    }

    // Shelf, a step from below half the threshold onto eight flat samples over it
    for (int64_t a = first + 1; a + 7 <= last; a++) {
        if (!judged(a - 1) || at(a - 1).y >= 32 * threshold) continue;
        int low, high;
        bool raised = true;
        for (int64_t j = a; j <= a + 7; j++)
            raised = raised && judged(j) && at(j).y > 64 * threshold;
        if (raised && flat(a, a + 7, low, high)) return true;
    }

    // Concave fall and kink in the fall, 3 to 18 samples after the first largest sample
    {
        int64_t peak_at = -1;
        for (int64_t j = first; j <= last; j++)
            if (judged(j) && (peak_at < 0 || at(j).x > at(peak_at).x)) peak_at = j;
        for (int64_t j = peak_at + 3; peak_at >= 0 && j <= peak_at + 18; j++) {
            if (judged(j - 1) && judged(j) && judged(j + 1) && at(j - 1).x + at(j + 1).x - 2 * at(j).x < -threshold)
                return true;
            if (!judged(j - 2) || !judged(j - 1) || !judged(j) || !judged(j + 1) || !judged(j + 2)) continue;
            const int kink = at(j - 2).x - 4 * at(j - 1).x + 6 * at(j).x - 4 * at(j + 1).x + at(j + 2).x;
            if (kink > 4 * threshold || kink < -4 * threshold) return true;
        }
    }

    // Stuck to the end and sawtooth, for the bits whose two blocks exceed PU_THR
    for (int bit = 0; bit <= 12; bit++) {
        if ((2 << bit) <= threshold) continue;
        auto value = [this, bit](int64_t j) { return (uint32_t(uint16_t(at(j).x)) >> bit) & 1; };
        int64_t previous = -1;
        int low = 0, high = 0;
        bool fall_seen = false, rise_seen = false;
        for (int64_t j = first; j <= last; j++) {
            if (!judged(j)) continue;
            const int x = at(j).x;

            // A change of the bit starts the range and the sawtooth afresh
            if (previous < 0 || value(j) != value(previous)) {
                low = high = x;
                fall_seen = rise_seen = false;
                previous = j;
                continue;
            }
            low = std::min(low, x);
            high = std::max(high, x);

            // Steps of 1/2 to 3/2 of the bit's weight, in halves
            if (previous == j - 1) {
                const int64_t step = 2 * int64_t(x - at(j - 1).x);
                const int64_t lower = int64_t(1) << bit;
                const int64_t upper = int64_t(3) << bit;
                if (step > lower && step < upper) {
                    if (fall_seen) return true;

                    // A rise opens the pair only where it turns the signal back up above the baseline
                    if (judged(j - 2) && at(j - 2).x > at(j - 1).x && at(j - 1).y > 32 * threshold) rise_seen = true;
                }
                if (-step > lower && -step < upper) {
                    if (rise_seen) return true;
                    fall_seen = true;
                }
            }
            previous = j;
        }
        if (previous >= 0 && high - low > (2 << bit)) return true;
    }
    return false;
}

// Low bits held over 32 valid samples without over-range while a higher bit moves, in a window that
// ends from the span's first index to 31 past its last
uint16_t ChannelModel::stuck_hold_window(const ChannelConfig& config, int64_t t) const {
    const int last_end = config.span_last();
    if (!build_.stuck_hold || config.noise_bits == 0 || last_end == INT_MIN) return 0;
    auto raw = [this](int64_t j) { return uint32_t(uint16_t(at(j).x)) & 0x3FFF; };
    uint16_t stuck = 0;
    const int64_t first = std::max<int64_t>(kHoldWindow - 1, t + config.span_first());
    for (int64_t m = first; m <= t + last_end + kHoldWindow - 1; m++) {
        bool counts = true;
        for (int64_t j = m - kHoldWindow + 1; j <= m && counts; j++)
            counts = at(j).valid && !at(j).overrange;
        if (!counts) continue;
        for (int bit = 0; bit < config.noise_bits; bit++) {
            bool held = true, higher_moved = false;
            for (int64_t j = m - kHoldWindow + 2; j <= m; j++) {
                held = held && ((raw(j) ^ raw(j - 1)) >> bit & 1) == 0;
                higher_moved = higher_moved || (raw(j) >> (bit + 1)) != (raw(j - 1) >> (bit + 1));
            }
            if (held && higher_moved) stuck |= uint16_t(1u << bit);
        }
    }
    return stuck;
}

// Edge detector on y of valid indices, falling after reset with level 0
void ChannelModel::pileup_detector(int64_t n, const Past& now) {
    while (!pending_pu_thr_.empty() && pending_pu_thr_.front().first <= n) {
        pu_thr_ = pending_pu_thr_.front().second;
        pending_pu_thr_.pop_front();
    }
    Past& mark = history_[size_t(n & (kHistory - 1))];
    mark.pileup = 0;
    mark.reference = level_;
    if (pu_thr_ == 0) {
        rising_ = false;
        level_ = 0;
        return;
    }
    if (!now.valid) return;
    const int32_t threshold = 64 * pu_thr_;
    if (!rising_) {
        if (now.y >= level_ + threshold) {
            const bool steep = y_at(n - 4) < level_ + threshold / 2;
            mark.pileup = uint8_t(kPileupEdge | (steep ? kPileupSteep : 0));
            rising_ = true;
            level_ = now.y;
        } else {
            level_ = std::max(0, std::min(level_, now.y));
        }
    } else if (now.y <= level_ - threshold) {
        mark.pileup = kPileupPeak;
        rising_ = false;
        level_ = std::max(0, now.y);
    } else {
        level_ = std::max(level_, now.y);
    }
}

// PU_PRE, PU_IN, PU_POST and the shift test over the windows latched at the trigger
void ChannelModel::inspect_pileup(Event& event, const ChannelConfig& config) const {
    event.shift = kShiftAbstain;
    const int last_end = config.span_last();
    if (last_end == INT_MIN) return;
    const int64_t first = event.t + config.span_first();
    const int64_t last = event.t + last_end;
    auto edge = [this](int64_t j) { return (pileup_at(j) & kPileupEdge) != 0; };
    auto steep = [this](int64_t j) { return (pileup_at(j) & kPileupSteep) != 0; };

    for (int64_t j = first - config.pu_pre; j < first; j++)
        if (edge(j)) event.reasons |= 1u << kPileupPre;
    if (event.recovery.verdict != kNoPileupEdge && !event.recovered()) event.reasons |= 1u << kPileupIn;
    for (int64_t j = last + 1; j <= last + config.pu_post; j++)
        event.pu_post |= edge(j);

    // PU_PRE and PU_IN are close-time reasons too, so they cancel the forest's verdicts
    if (event.reasons & kCancelReasons) event.reasons &= uint16_t(~(1u << kForest | 1u << kTable));

    // A recovered event's post-gate samples hold the second pulse
    bool abstain = event.pu_off || event.recovered();
    int64_t sum = 0;
    for (int64_t j = last + 1; j <= last + kShiftSamples + kShiftGuard; j++) {
        abstain |= steep(j);
        if (j > last + kShiftSamples) continue;
        abstain |= !at(j).valid;
        sum += at(j).y;
    }
    if (abstain) return;
    const int64_t mean = sum >= 0 ? sum / kShiftSamples : -((-sum + kShiftSamples - 1) / kShiftSamples);
    event.shift = int(std::clamp<int64_t>(mean, -32767, 32767));
    if (config.shift_limit != 0 && std::llabs(mean) > config.shift_limit) event.reasons |= 1u << kShift;
}

// The first PU_IN edge n of the span, an edge after a peak from t + min(S, 0) on, gives the cut
// c = n - CUT_BACK and the level A over the L samples before it
RecoveryResult ChannelModel::recover_event(const ChannelConfig& config, int64_t t) const {
    RecoveryResult result;
    const int last_end = config.span_last();
    if (last_end == INT_MIN) return result;
    const int64_t first = t + config.span_first();
    for (int64_t j = t + std::min(config.span_first(), 0); j <= t + last_end; j++) {
        if (j >= first && (pileup_at(j) & kPileupEdge) && result.peak >= 0) {
            result.edge = j;
            break;
        }
        if (pileup_at(j) & kPileupPeak) result.peak = j;
    }
    if (result.edge < 0) {
        result.peak = -1;
        return result;
    }

    result.reference = pileup_reference_at(result.edge);
    result.cut = result.edge - config.cut_back;
    const int64_t length = int64_t{1} << config.fit_log2;
    // Floored mean of the L samples from first, and whether each is valid
    auto window_level = [&](int64_t first, bool& valid) {
        valid = true;
        int64_t sum = 0;
        for (int64_t j = first; j < first + length; j++) {
            valid = valid && j >= 0 && at(j).valid;
            sum += y_at(j);
        }
        return int32_t(floor_shift(sum, config.fit_log2));
    };
    const int64_t window = result.cut - length;
    bool valid = true;
    result.level = window_level(window, valid);

    // Check level K over the L samples that end 32 before the level window
    const int64_t check_window = window - 32;
    bool check_valid = true;
    result.check_level = window_level(check_window, check_valid);
    result.decay_test = config.check_margin != 0;
    const int64_t difference = int64_t(result.level) - predicted_level(result.check_level, config.decay32);
    const bool decay_passes = config.check_margin == 0 ||
                              (result.peak < check_window && check_valid &&
                               std::llabs(difference) <= 64 * int64_t(config.check_margin));

    // Conditions in the order of the specification; the first that fails names the verdict
    if (!config.recover)
        result.verdict = kRecoverOff;
    else if (result.cut < t + config.recover_min)
        result.verdict = kCutTooEarly;
    else if (result.peak >= window)
        result.verdict = kPeakInLevelWindow;
    else if (!valid)
        result.verdict = kInvalidInLevelWindow;
    else if (int64_t(result.level) > int64_t(result.reference) + 64 * int64_t(config.recover_margin))
        result.verdict = kTailNotFalling;
    else if (!decay_passes)
        result.verdict = kDecayTestFailed;
    else
        result.verdict = kRecovered;
    return result;
}

// Block

BlockModel::BlockModel(const BuildOptions& options) : build(options) { reset(); }

void BlockModel::reset() {
    for (int c = 0; c < kNumChannels; c++)
        channel_[c].reset(c, build);
    tree_[0] = TreeBank();
    tree_[1] = TreeBank();

    // Settings are registers and clear. Weights are RAM and stay, except in a bank whose walk the reset cuts.
    const bool walk_cut = walk_edge_ >= 0 && index_ - 1 < walk_end();
    for (int b = 0; b < 2; b++)
        for (FitTable& table : fit_[b]) {
            table.setting = 0;
            if (walk_cut && b == walk_bank_)
                for (auto& phase : table.known)
                    std::fill(std::begin(phase), std::end(phase), false);
        }
    walk_edge_ = INT64_MIN / 2;
    cleared_from_[0] = cleared_from_[1] = INT64_MAX;
    active_bank_ = 0;
    run_ = false;
    index_ = 0;
    table_faults_ = 0;
    table_faults_max_ = 0;
    swap_edge_ = INT64_MIN / 2;
    done_.clear();
    coinc.reset();
    led_.reset();
    irq_led_ = false;
    led_ambiguous_ = 0;
    time_ = previous_time_ = time_load_ = 0;
    time_armed_ = false;
    std::fill(std::begin(pps_), std::end(pps_), false);
}

// A PPS edge at k (low at k-1, high at k and k+1) loads C at k+2 when armed before k+2
void BlockModel::step(const LaneSample lanes[kNumChannels], bool pps) {
    const bool pps_edge = !pps_[0] && pps_[1] && pps_[2];
    if (pps_edge && time_armed_) {
        time_ = time_load_;
        time_armed_ = false;
    } else if (index_ > 0) {
        time_ = (time_ + 1) & ((uint64_t{1} << 48) - 1);
    }
    pps_[0] = pps_[1];
    pps_[1] = pps_[2];
    pps_[2] = pps;

    settle_releases();
    led_.begin_edge(index_, time_);
    const size_t before = done_.size();
    for (int c = 0; c < kNumChannels; c++) {
        const BankView banks[2] = {{&tree_[0].table, &fit_[0][c], tree_[0].valid},
                                   {&tree_[1].table, &fit_[1][c], tree_[1].valid}};
        channel_[c].step(index_, lanes[c], run_, active_bank_, banks, previous_time_, led_, done_);
        if (channel_[c].last_trigger_edge == index_) led_.trigger(c, index_ - 1);
    }
    previous_time_ = time_;
    led_window_index(index_);
    for (ChannelModel& c : channel_)
        if (c.last_trigger_edge == index_)
            for (ChannelModel::Slot& s : c.slot)
                if (s.used && s.t == index_ - 1) bound_slot(s);

    // Late fields of the events that just finished, then their admission in close order
    for (size_t i = before; i < done_.size(); i++) {
        Event& event = done_[i];
        if (event.reasons & (1u << kTable)) table_faults_ += uint64_t(event.forest.table_fault_trees);
        table_faults_max_ += uint64_t(event.forest.table_fault_trees);
        event.cls = (event.reasons != 0 || event.led) ? kReject : event.forest.cls;
    }
    std::vector<const Event*> admitted;
    for (size_t i = before; i < done_.size(); i++)
        admitted.push_back(&done_[i]);
    std::sort(admitted.begin(), admitted.end(), [](const Event* a, const Event* b) { return a->before(*b); });
    for (const Event* event : admitted)
        led_.admit(*event, event->close, index_);
    if (led_.alarm()) irq_led_ = true;
    index_++;
}

std::vector<Event> BlockModel::events() const {
    std::vector<Event> sorted = done_;
    std::sort(sorted.begin(), sorted.end(), [](const Event& a, const Event& b) { return a.before(b); });

    if (build.coinc) coinc.apply(sorted);
    if (captured_bit)
        for (Event& event : sorted)
            event.captured = captured_bit(event);
    return sorted;
}

uint64_t BlockModel::triggers() const {
    uint64_t total = 0;
    for (const ChannelModel& c : channel_)
        total += c.triggers;
    return total;
}

uint64_t BlockModel::ambiguous() const {
    uint64_t total = 0;
    for (const ChannelModel& c : channel_)
        total += c.ambiguous;
    return total;
}

// The coincidence result at t + W + 12, with W as it stands at edge t + 11
void BlockModel::bound_slot(ChannelModel::Slot& slot) const {
    slot.due_first = slot.own_first;
    slot.due_last = slot.own_last;
    if (build.coinc) {
        const int64_t due = slot.t + coinc.window_for(slot.t) + kCoincDue;
        slot.due_first = std::max(slot.due_first, due);
        slot.due_last = std::max(slot.due_last, due);
    }
    slot.held_until = slot.due_first - 1;
    slot.maybe_until = slot.due_last + kFreeQueue - 1;
}

// A slot whose due edge is exact is freed there when no other slot can be waiting at that edge.
// Every slot that could is known two edges ahead, since a later trigger falls due five edges on at
// the earliest.
void BlockModel::settle_releases() {
    for (ChannelModel& c : channel_)
        for (ChannelModel::Slot& s : c.slot) {
            const int64_t due = s.due_first;
            if (!s.used || s.due_last != due || s.maybe_until < due || due > index_ + 2) continue;
            bool waiting = false;
            for (const ChannelModel& other : channel_)
                for (const ChannelModel::Slot& o : other.slot)
                    waiting |= &o != &s && o.used && o.due_first <= due && o.maybe_until + 1 >= due;
            if (!waiting) s.maybe_until = due - 1;
        }
}

// 0 not held, 1 held, 2 may be held; the old bank is held for 32 cycles after a swap
int BlockModel::bank_held(int bank) const {
    const int64_t edge = index_ - 1;
    if (bank != active_bank_ && edge > swap_edge_ && edge <= swap_edge_ + 32) return 1;
    int held = 0;
    for (const ChannelModel& c : channel_)
        for (const ChannelModel::Slot& s : c.slot)
            if (s.used && s.bank == bank) {
                if (index_ <= s.held_until) return 1;
                if (index_ <= s.maybe_until) held = 2;
            }
    return held;
}

// Register writes that change what the model predicts; the result is false for a refused write
bool BlockModel::apb_write(uint32_t address, uint32_t data) {
    if (address == 0x038) time_load_ = (time_load_ & ~uint64_t(0xFFFFFFFF)) | data;
    if (address == 0x03C) time_load_ = (time_load_ & 0xFFFFFFFF) | uint64_t(data & 0xFFFF) << 32;

    // An arm written at the load edge itself waits for the next PPS edge
    if (address == 0x040 && (data & 1)) time_armed_ = true;
    if (address == 0x008) {
        run_ = data & 1;
        return true;
    }
    if (address == 0x05000 && build.coinc) {
        coinc.write_window(index_ - 1, data);
        for (ChannelModel& c : channel_)
            for (ChannelModel::Slot& s : c.slot)
                if (s.used && s.t + 11 >= index_ - 1) bound_slot(s);
    }
    if (address == 0x00C) {
        // A COMMIT completing by edge j + 2 is served by the take at j, as a shadow write is
        if (data & 1)
            for (ChannelModel& c : channel_)
                if (index_ - 1 > c.take_index() + 2) c.commit_pending = true;
        return true;
    }
    if (address >= 0x01000 && address < 0x01800) {
        const int c = int((address - 0x01000) >> 7);
        const uint32_t offset = address & 0x7F;
        if (offset == 0x00 && !build.fit) data &= ~(1u << kFitRecordBit);
        if (offset >= 0x10 && offset <= 0x24 && !ChannelConfig::gate_word_accepted(data)) return false;
        if (offset == 0x40 && !ChannelConfig::recover_word_accepted(data)) return false;
        if (offset <= 0x50) {
            // STEP_ARM, FREEZE_HALF and NOISE_BITS are kept only where the design has them
            if (offset == 0x04)
                data &= 0x0FFF3FFFu | (build.step_arm ? 1u << kStepArmBit : 0u) |
                        (build.freeze_half ? 1u << kFreezeHalfBit : 0u);
            if (offset == 0x3C) data &= build.stuck_hold ? 0x03FFFFFFu : 0x00FFFFFFu;
            channel_[c].shadow[offset >> 2] = data;
            channel_[c].late_shadow_write(index_ - 1);
        }
        if (offset == 0x60) channel_[c].clear_lane_status(index_ - 1, data);
        return true;
    }
    if (address >= 0x10000 && address < 0x12000) return tree_write(address, data);
    if (address == 0x12000) return tree_command(data);
    if (address >= 0x12010 && address < 0x12030 && (address & 0xF) <= 8) return tree_write(address, data);
    if (address >= 0x20000 && address < 0x40000) return build.fit && fit_write(address, data);
    if (LedModel::in_region(address)) return led_write(address, data);
    if (address == 0x020 && ((data >> kLedIrqBit) & 1)) irq_led_ = false;
    return true;
}

// Index n of a window on a masked channel is dead, whatever the channel did there
void BlockModel::led_window_index(int64_t n) {
    uint16_t inside = 0;
    for (int c = 0; c < kNumChannels; c++) {
        if (channel_[c].busy_at(n) & kBusyEvent) inside |= uint16_t(1u << c);
        if (led_.dead_index(c, n) && (channel_[c].arm_state_at(n) & kArmLive)) {
            channel_[c].live--;
            channel_[c].dead++;
        }
    }
    led_.end_edge(n, inside);
}

// SCALE is refused while a slot is held. A slot that may or may not be held makes the write ambiguous.
bool BlockModel::led_write(uint32_t address, uint32_t data) {
    const int64_t edge = index_ - 1;
    bool held = false, maybe = false;
    for (const ChannelModel& c : channel_)
        for (const ChannelModel::Slot& s : c.slot)
            if (s.used) {
                held = held || edge <= s.held_until;
                maybe = maybe || edge <= s.maybe_until;
            }
    const bool scale_change = address == 0x06000 && ((data >> 2) & 1) != uint32_t(led_.settings().scale);
    if (scale_change && !run_ && maybe && !held) led_ambiguous_++;
    const size_t fires = led_.fires().size();
    const bool accepted = led_.write(edge, address, data, run_, maybe, time_);

    // A command fire with LED_DELAY 0 opens its window at the index the channels already took
    if (led_.fires().size() != fires && led_.fires().back().delay == 0) led_window_index(edge);
    return accepted;
}

bool BlockModel::tree_write(uint32_t address, uint32_t data) {
    const int bank = address >= 0x12000 ? int((address - 0x12010) >> 4) : int((address >> 12) & 1);
    TreeBank& b = tree_[bank];
    if (bank == active_bank_ || bank_held(bank) != 0) return false;

    auto accept = [&b]() {
        b.valid = false;
        return true;
    };
    auto refuse = [&b]() {
        b.failed = true;
        return false;
    };

    // Count and thresholds
    if (address >= 0x12000) {
        switch (address & 0xF) {
        case 0x0:
            if ((data & 0xF) == 0 || (data & 0xF) > 8) return refuse();
            b.table.trees = int(data & 0xF);
            return accept();
        case 0x4:
            b.table.neutron_thr = int16_t(data & 0xFFFF);
            return accept();
        default:
            b.table.gamma_thr = int16_t(data & 0xFFFF);
            return accept();
        }
    }

    // Node words: the low word waits for its high word
    const int tree = int((address >> 8) & 0xF);
    const int node = int((address >> 3) & 0x1F);
    if (tree >= kNumTrees) return refuse();
    if ((address & 4) == 0) {
        b.low_word[tree][node] = data;
        return accept();
    }
    if (node == kTreeNodes) return refuse();
    const uint64_t word = uint64_t(data) << 32 | b.low_word[tree][node];
    if ((word >> 62) == 3) return refuse();
    uint32_t children = 0;
    const bool leaf_word = (word >> 62) == kLeaf;
    const bool ratio_word = (word >> 62) == kRatio;
    if (!leaf_word && (node_x(word) >= kNumFeatures || (ratio_word && node_y(word) >= kNumFeatures))) return refuse();
    for (int lsb : {42, 32}) {
        if (leaf_word && lsb == 32) break;
        const unsigned child = unsigned(word >> lsb) & 0x3FF;
        const unsigned kind = child >> 8;
        const int index = int(child & 0x1F);
        if (kind == 3) return refuse();
        if (kind == kChildNode && leaf_word) return refuse();
        if (kind == kChildNode) {
            if (index <= node || index > 30) return refuse();
            children |= 1u << index;
        }
    }
    b.table.node[tree][node] = word;
    b.written[tree] |= 1u << node;
    b.referenced[tree] |= children;
    return accept();
}

void BlockModel::clear_bank(int bank) {
    TreeBank& b = tree_[bank];
    b.valid = false;
    b.failed = false;
    std::fill(std::begin(b.written), std::end(b.written), 0u);
    std::fill(std::begin(b.referenced), std::end(b.referenced), 0u);
}

bool BlockModel::tree_command(uint32_t data) {
    const int command = int(data & 3);
    const int bank = int((data >> 4) & 1);
    if (command == 1) {
        if (!tree_[1 - active_bank_].valid) return false;
        active_bank_ = 1 - active_bank_;
        swap_edge_ = index_ - 1;
        return true;
    }
    if (command == 0) return true;
    if (bank == active_bank_ || bank_held(bank) != 0) return false;
    if (command == 3) {
        clear_bank(bank);
        if (build.fit) {
            for (FitTable& table : fit_[bank]) {
                table = FitTable();
                for (auto& phase : table.known)
                    std::fill(std::begin(phase), std::end(phase), true);
            }
            walk_edge_ = index_ - 1;
            walk_bank_ = bank;
            cleared_from_[bank] = std::min(cleared_from_[bank], walk_end() + 1);
        }
        return true;
    }
    // VALIDATE is refused while the tree count is 0, its reset value, and with the failed flag set.
    // A refused VALIDATE leaves the bank as it was: valid or loading, failed flag and masks kept.
    TreeBank& b = tree_[bank];
    bool complete = b.table.trees != 0 && !b.failed;
    for (int tree = 0; tree < b.table.trees; tree++)
        complete = complete && (b.written[tree] & 1) && (b.referenced[tree] & ~b.written[tree]) == 0;

    // No event may read weights from before the reset
    if (build.fit && cleared_from_[bank] > index_ - 1)
        for (const FitTable& table : fit_[bank])
            complete = complete && !FitSetting::decode(table.setting).on;
    if (!complete) return false;
    b.valid = true;
    return true;
}

// Weight words, broadcast weights and settings. The rest of the region answers PSLVERR.
bool BlockModel::fit_write(uint32_t address, uint32_t data) {
    if (address < 0x30000) {
        const int bank = int((address >> 15) & 1);
        if (!writable(bank)) return false;
        const int c = int((address >> 11) & 0xF);
        const int phase = int((address >> 9) & 3);
        const int entry = int((address >> 2) & 0x7F);
        fit_[bank][c].weight[phase][entry] = data;
        fit_[bank][c].known[phase][entry] = true;
        tree_[bank].valid = false;
        return true;
    }
    if (address < 0x32000) {
        if ((address & 0xFFF) >= 0x800) return false;
        const int bank = int((address >> 12) & 1);
        if (!writable(bank)) return false;
        const int phase = int((address >> 9) & 3);
        const int entry = int((address >> 2) & 0x7F);
        for (FitTable& table : fit_[bank]) {
            table.weight[phase][entry] = data;
            table.known[phase][entry] = true;
        }
        tree_[bank].valid = false;
        return true;
    }
    const uint32_t offset = address & 0xFF;
    if (address >= 0x32200 || offset > 0x40) return false;
    const int bank = int((address >> 8) & 1);
    if (!writable(bank)) return false;
    if (!FitSetting::accepted(data)) {
        tree_[bank].failed = true;
        return false;
    }
    for (int c = 0; c < kNumChannels; c++)
        if (offset == 0x40 || int(offset >> 2) == c) fit_[bank][c].setting = data & FitSetting::kFields;
    tree_[bank].valid = false;
    return true;
}

bool BlockModel::fit_read(uint32_t address, uint32_t& data, bool& known) const {
    data = 0;
    known = true;
    if (!build.fit || address < 0x20000 || address >= 0x40000) return false;
    if (address < 0x30000) {
        const FitTable& table = fit_[(address >> 15) & 1][(address >> 11) & 0xF];
        const int phase = int((address >> 9) & 3);
        const int entry = int((address >> 2) & 0x7F);
        data = table.weight[phase][entry];
        known = table.known[phase][entry];
        return true;
    }
    if (address < 0x32000) return (address & 0xFFF) < 0x800;
    const uint32_t offset = address & 0xFF;
    if (address >= 0x32200 || offset > 0x40) return false;
    if (offset < 0x40) data = fit_[(address >> 8) & 1][offset >> 2].setting;
    return true;
}

// Named fit registers, VALIDATE and CLEAR
bool BlockModel::waits_for_walk(uint32_t address, bool write, uint32_t data) const {
    if (!build.fit) return false;
    if (write && address == 0x12000) return (data & 3) >= 2;
    if (address >= 0x20000 && address < 0x30000) return true;
    if (address >= 0x30000 && address < 0x32000) return (address & 0xFFF) < 0x800;
    return address >= 0x32000 && address < 0x32200 && (address & 0xFF) <= 0x40;
}

uint32_t BlockModel::tree_status_fit(int64_t edge) const {
    if (!build.fit) return 0;
    uint32_t status = walk_running(edge) ? 1u << 9 : 0u;
    for (int b = 0; b < 2; b++)
        if (cleared_from_[b] <= edge) status |= 1u << (7 + b);
    return status;
}

}  // namespace kp
