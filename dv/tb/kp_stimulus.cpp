// Scintillator pulses and lane faults for the converter inputs
#include "kp_stimulus.h"

#include <algorithm>
#include <cmath>

namespace kp {

uint64_t named_seed(const std::string& name, uint64_t seed) {
    // FNV-1a over the name, then the test seed
    uint64_t hash = 1469598103934665603ull;
    for (char c : name) {
        hash ^= uint8_t(c);
        hash *= 1099511628211ull;
    }
    return hash ^ (seed * 0x9E3779B97F4A7C15ull);
}

Lane::Lane(uint64_t seed, int offset, double noise_lsb)
    : noise_(seed), arrivals_(seed ^ 0x5DEECE66Dull), offset_(offset), noise_lsb_(noise_lsb) {}

// Box-Muller on the raw generator, so that every library gives the same noise
double Lane::gaussian() {
    if (spare_ready_) {
        spare_ready_ = false;
        return spare_;
    }
    const double scale = 1.0 / 18446744073709551616.0;
    double u1 = (double(noise_()) + 1.0) * scale;
    double u2 = double(noise_()) * scale;
    const double radius = std::sqrt(-2.0 * std::log(u1));
    spare_ = radius * std::sin(2.0 * M_PI * u2);
    spare_ready_ = true;
    return radius * std::cos(2.0 * M_PI * u2);
}

void Lane::poisson(double rate_per_cycle, int64_t first, int64_t last, double neutron_share, double min_amplitude,
                   double max_amplitude) {
    const double scale = 1.0 / 18446744073709551616.0;
    double time = double(first);
    while (true) {
        time += -std::log((double(arrivals_()) + 1.0) * scale) / rate_per_cycle;
        if (time > double(last)) break;
        Pulse pulse;
        pulse.start = time;
        pulse.neutron = double(arrivals_()) * scale < neutron_share;
        pulse.shape = pulse.neutron ? neutron_shape() : gamma_shape();
        pulse.amplitude = min_amplitude + (max_amplitude - min_amplitude) * double(arrivals_()) * scale;
        pulses_.push_back(pulse);
    }
    std::sort(pulses_.begin(), pulses_.end(), [](const Pulse& a, const Pulse& b) { return a.start < b.start; });
}

// Pulses stay in start order, which sample() relies on
void Lane::add_pulse(const Pulse& pulse) {
    const auto later = std::upper_bound(pulses_.begin(), pulses_.end(), pulse.start,
                                        [](double start, const Pulse& p) { return start < p.start; });
    const size_t position = size_t(later - pulses_.begin());
    pulses_.insert(later, pulse);
    first_live_ = std::min(first_live_, position);
}

void Lane::add_muon(double start, int saturated_samples) {
    Pulse pulse;
    pulse.start = start;
    pulse.amplitude = 7000;
    pulse.shape = gamma_shape();
    add_pulse(pulse);
    const int64_t first = int64_t(std::ceil(start)) + 1;
    faults_.push_back(Fault{Fault::kSaturate, first, first + saturated_samples - 1, 0, 0, 0, 0});
}

double Lane::pulse_value(const Pulse& pulse, double n) {
    const double tau = n - pulse.start;
    if (tau < 0) return 0;
    const double fast = (1.0 - pulse.shape.slow_fraction) * std::exp(-tau / pulse.shape.fast);
    const double slow = pulse.shape.slow_fraction * std::exp(-tau / pulse.shape.slow);
    return pulse.amplitude * (fast + slow) * (1.0 - std::exp(-tau / pulse.shape.rise));
}

double Lane::level(int64_t n) const {
    double value = true_offset();
    for (const Fault& f : faults_) {
        if (f.kind != Fault::kRamp || n < f.first) continue;
        value += f.slope * double(std::min(n, f.last) - f.first);
    }
    return value;
}

double Lane::undershoot(int64_t n) const {
    double value = 0;
    for (const Fault& f : faults_)
        if (f.kind == Fault::kUndershoot && n >= f.first && n <= f.last)
            value += f.depth * std::exp(-double(n - f.first) / 60.0);
    return value;
}

bool Lane::altered(int64_t first, int64_t last) const {
    const auto at = std::lower_bound(altered_.begin(), altered_.end(), first);
    return at != altered_.end() && *at <= last;
}

int64_t Lane::altered_count(int64_t first, int64_t last) const {
    const auto from = std::lower_bound(altered_.begin(), altered_.end(), first);
    const auto to = std::upper_bound(altered_.begin(), altered_.end(), last);
    return to > from ? int64_t(to - from) : 0;
}

LaneSample Lane::sample(int64_t n) {
    double value = level(n) - undershoot(n) + noise_lsb_ * gaussian();

    // Pulses, each cut off after 20 slow time constants
    while (first_live_ < pulses_.size() && pulses_[first_live_].start + 20 * pulses_[first_live_].shape.slow < n)
        first_live_++;
    for (size_t i = first_live_; i < pulses_.size() && pulses_[i].start <= n; i++) {
        Pulse& pulse = pulses_[i];
        if (pulse.gain < 0) pulse.gain = gain_at(int64_t(std::floor(pulse.start)));
        value += pulse.gain * pulse_value(pulse, double(n));
    }

    LaneSample lane;
    lane.valid = true;
    bool overrange = false;
    for (const Fault& f : faults_) {
        if (n < f.first || n > f.last) continue;
        if (f.kind == Fault::kValidGap) lane.valid = false;
        if (f.kind == Fault::kOverrange) overrange = true;
        if (f.kind == Fault::kSaturate) value = 9000;
    }

    long code = std::lround(value);
    if (code > 8191 || code < -8192) overrange = true;
    code = std::clamp(code, -8192l, 8191l);
    const long clean = code;
    for (const Fault& f : faults_)
        if (f.kind == Fault::kStuckBit && n >= f.first && n <= f.last)
            code = f.value ? (code | (1l << f.bit)) : (code & ~(1l << f.bit));
    if (code != clean && (altered_.empty() || altered_.back() < n)) altered_.push_back(n);
    lane.x = int16_t(code & 0x2000 ? (code | ~0x3FFFl) : (code & 0x3FFF));
    lane.overrange = overrange;
    return lane;
}

}  // namespace kp
