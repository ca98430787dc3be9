// Live time of a lane from the stimulus' own pulse times
#include "kp_true_live.h"

#include <algorithm>
#include <climits>
#include <cmath>

namespace kp {

// Pulses in start order, each cut off after 20 slow time constants as the lane does
std::vector<double> TrueLiveTime::pulse_signal(const Lane& lane, int64_t first, int64_t last) {
    std::vector<Pulse> pulses = lane.pulses();
    std::sort(pulses.begin(), pulses.end(), [](const Pulse& a, const Pulse& b) { return a.start < b.start; });
    std::vector<double> y;
    size_t first_pulse = 0;
    for (int64_t n = first - kLead; n < last; n++) {
        while (first_pulse < pulses.size() &&
               pulses[first_pulse].start + 20 * pulses[first_pulse].shape.slow < double(n))
            first_pulse++;
        double value = 0;
        for (size_t k = first_pulse; k < pulses.size() && pulses[k].start <= double(n); k++) {
            const Pulse& p = pulses[k];
            const double tau = double(n) - p.start;
            const double fast = (1.0 - p.shape.slow_fraction) * std::exp(-tau / p.shape.fast);
            const double slow = p.shape.slow_fraction * std::exp(-tau / p.shape.slow);
            value += p.amplitude * (fast + slow) * (1.0 - std::exp(-tau / p.shape.rise));
        }
        y.push_back(64.0 * value);
    }
    return y;
}

TrueLiveTime::TrueLiveTime(const std::vector<double>& signal, const ChannelConfig& config, int64_t first,
                           int64_t last)
    : first_(first) {
    live_.assign(size_t(std::max<int64_t>(0, last - first)), 0);
    if (!config.enable) return;

    auto y_at = [&](int64_t n) {
        const int64_t i = n - first + kLead;
        return i >= 0 && i < int64_t(signal.size()) ? signal[size_t(i)] : 0.0;
    };
    // A step arm measures the CFD from the sample before the arm. The offset then cancels exactly, so
    // rounding removes only the floating-point residue and a tie at 0 stays a tie.
    bool referenced = false;
    double reference = 0;
    auto cfd = [&](int64_t n) {
        const double s = 64.0 * y_at(n - config.cfd_delay) - double(config.cfd_fraction) * y_at(n);
        return referenced ? std::round(s - (64.0 - config.cfd_fraction) * reference) : s;
    };

    const double level = config.arm_level();
    const bool any_gate = config.last_gate_end() != INT_MIN || config.peak.enabled();
    const int64_t reach = (any_gate ? config.close_offset() : -64) + 65;
    bool armed = false;
    bool rearmed = true;
    int64_t arm = 0;
    int64_t end = -1;
    int64_t last_t = INT64_MIN / 2;
    for (int64_t n = first; n < last; n++) {
        // After an event the signal must fall below half the arm level before the next arm
        if (!armed && n > end && y_at(n) < level / 2) rearmed = true;
        const bool blocked = n >= last_t + 2 && n <= last_t + 8;

        // With STEP_ARM a rise of ARM_THR between two samples arms whether or not the channel is
        // re-armed, and the wait for the re-arm is live. The difference of two driven samples is a
        // whole number of LSB, and rounding only removes the offset's floating-point residue.
        const bool available = !armed && (rearmed || config.step_arm) && n > end && !blocked;
        const bool level_arms = rearmed && y_at(n - 1) < level && level <= y_at(n);
        const bool step_arms = config.step_arm && std::lround(y_at(n) - y_at(n - 1)) >= level;
        const bool arms = available && (level_arms || step_arms);
        if (arms) {
            armed = true;
            rearmed = false;
            arm = n;
            arms_++;
            step_arms_ += !level_arms;
            referenced = step_arms;
            reference = y_at(n - 1);
        }
        live_[size_t(n - first)] = available && !arms;

        if (armed && cfd(n - 1) < 0 && cfd(n) >= 0) {
            armed = false;
            last_t = n - 1;
            end = std::max(last_t + config.holdoff, last_t + reach);
        } else if (armed && n >= arm + std::max(config.arm_timeout, 1)) {
            armed = false;
            end = n;
            timeouts_++;
        }
    }
}

uint64_t TrueLiveTime::live(int64_t first, int64_t last) const {
    uint64_t total = 0;
    for (int64_t n = std::max(first, first_); n < last && n - first_ < int64_t(live_.size()); n++)
        total += live_[size_t(n - first_)];
    return total;
}

}  // namespace kp
