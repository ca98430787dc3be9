// Fit weights from a gamma and a neutron template, derived as software derives them
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <functional>
#include <vector>

#include "../model/kp_model.h"
#include "kp_stimulus.h"

namespace kp {

// A template as a function of the time in samples after its own CFD crossing
using FitTemplate = std::function<double(double)>;

// Weight words {w2, w1} of every phase, of which entries from length on are not used
struct FitWeights {
    int start = 0;
    int length = 0;
    uint32_t word[kFitPhases][kFitEntries] = {};
};

inline uint32_t fit_word(int w1, int w2) { return uint32_t(uint16_t(w1)) | uint32_t(uint16_t(w2)) << 16; }

// round(2^15 u) with halves away from zero, as std::round does, clamped to 16 bits
inline int fit_weight(double unit) { return int(std::clamp(std::round(32768.0 * unit), -32768.0, 32767.0)); }

// Phase p samples both templates at FIT_START + i - (2p + 1)/8, the centre of its quarter sample. A
// neutron template that lies wholly along the gamma template leaves w2 at 0.
inline FitWeights fit_weights(const FitTemplate& gamma, const FitTemplate& neutron, int start, int length) {
    FitWeights weights;
    weights.start = start;
    weights.length = length;
    const size_t count = size_t(length);
    auto dot = [count](const std::vector<double>& a, const std::vector<double>& b) {
        double sum = 0;
        for (size_t i = 0; i < count; i++)
            sum += a[i] * b[i];
        return sum;
    };

    for (int p = 0; p < kFitPhases; p++) {
        std::vector<double> g(count), v(count);
        for (size_t i = 0; i < count; i++) {
            const double x = start + double(i) - (2 * p + 1) / 8.0;
            g[i] = gamma(x);
            v[i] = neutron(x);
        }

        // Gamma at unit norm, then the neutron template without its gamma part
        const double g_norm = std::sqrt(dot(g, g));
        for (double& value : g)
            value /= g_norm;
        const double along = dot(v, g);
        for (size_t i = 0; i < count; i++)
            v[i] -= along * g[i];
        const double v_norm = std::sqrt(dot(v, v));

        for (size_t i = 0; i < count; i++)
            weights.word[p][i] = fit_word(fit_weight(g[i]), v_norm > 0 ? fit_weight(v[i] / v_norm) : 0);
    }
    return weights;
}

// Time from the start of a pulse to the crossing of 64 g(x - D) - F g(x), with F the CFD_FRACTION
// and D the delay in samples (CFD_DELAY + 1)
inline double cfd_crossing(const PulseShape& shape, int fraction, int delay) {
    Pulse pulse;
    pulse.amplitude = 1;
    pulse.shape = shape;
    auto cfd = [&](double x) {
        return 64 * Lane::pulse_value(pulse, x - delay) - fraction * Lane::pulse_value(pulse, x);
    };
    if (fraction == 0) return delay;

    // The signal is negative until the delayed pulse arrives. Step to the first crossing, then halve the step.
    double low = 1.0 / 64;
    double high = low;
    while (cfd(high) < 0 && high < 1024)
        high += 1.0 / 64;
    low = high - 1.0 / 64;
    for (int i = 0; i < 60; i++) {
        const double middle = (low + high) / 2;
        (cfd(middle) < 0 ? low : high) = middle;
    }
    return high;
}

// The stimulus's pulse of one shape as a template for a channel's fraction and delay
inline FitTemplate use_case_template(const PulseShape& shape, int fraction, int delay) {
    Pulse pulse;
    pulse.amplitude = 1;
    pulse.shape = shape;
    const double crossing = cfd_crossing(shape, fraction, delay);
    return [pulse, crossing](double x) { return Lane::pulse_value(pulse, crossing + x); };
}

// Weights of the use cases' gamma and neutron shapes
inline FitWeights use_case_weights(int fraction, int delay, int start, int length) {
    return fit_weights(use_case_template(gamma_shape(), fraction, delay),
                       use_case_template(neutron_shape(), fraction, delay), start, length);
}

}  // namespace kp
