// Scintillator pulses and lane faults for the converter inputs
#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "../model/kp_model.h"

namespace kp {

// Named seeds, so that a test's stimulus can be told by name in a report
uint64_t named_seed(const std::string& name, uint64_t seed);

struct PulseShape {
    double rise = 1.0;
    double fast = 3.0;
    double slow = 40.0;
    double slow_fraction = 0.05;
};

inline PulseShape gamma_shape() { return PulseShape{1.0, 3.0, 40.0, 0.05}; }
inline PulseShape neutron_shape() { return PulseShape{1.0, 3.0, 40.0, 0.25}; }

struct Pulse {
    double start = 0;
    double amplitude = 0;
    PulseShape shape;
    bool neutron = false;
    // Detector gain at the start, fixed when the lane first samples the pulse; negative until then
    double gain = -1;
};

// Fault windows, in sample indices counted from the end of reset; a ramp holds its last level,
// and a saturated window drives the converter past full scale
struct Fault {
    enum Kind { kValidGap, kOverrange, kStuckBit, kRamp, kUndershoot, kSaturate } kind;
    int64_t first = 0;
    int64_t last = 0;
    int bit = 0;
    int value = 0;
    double slope = 0;
    double depth = 0;
};

class Lane {
  public:
    Lane(uint64_t seed, int offset, double noise_lsb);

    void add_pulse(const Pulse& pulse);
    void add_fault(const Fault& fault) { faults_.push_back(fault); }
    void poisson(double rate_per_cycle, int64_t first, int64_t last, double neutron_share, double min_amplitude,
                 double max_amplitude);
    LaneSample sample(int64_t n);

    // A cosmic muon: a large pulse held at full scale, with over-range, for a number of samples
    void add_muon(double start, int saturated_samples = 40);

    // Noise-free parts of the signal, in LSB: one pulse, the offset with its ramps, and undershoot
    static double pulse_value(const Pulse& pulse, double n);
    double level(int64_t n) const;
    double undershoot(int64_t n) const;

    // Whether a stuck bit changed some sample from first to last, and how many it changed
    bool altered(int64_t first, int64_t last) const;
    int64_t altered_count(int64_t first, int64_t last) const;

    // After a reset, sample indices start again from 0
    void restart() {
        pulses_.clear();
        faults_.clear();
        altered_.clear();
        first_live_ = 0;
    }

    int offset() const { return offset_; }

    // Detector gain as a function of the sample index, applied to every pulse at its start
    void set_gain(std::function<double(int64_t)> gain) { gain_ = std::move(gain); }
    double gain_at(int64_t n) const { return gain_ ? gain_(n) : 1.0; }
    bool has_gain() const { return bool(gain_); }

    // A part of an LSB added to the offset before the converter rounds
    void set_offset_fraction(double fraction) { fraction_ = fraction; }
    double true_offset() const { return offset_ + fraction_; }
    const std::vector<Pulse>& pulses() const { return pulses_; }
    const std::vector<Fault>& faults() const { return faults_; }

  private:
    double gaussian();

    std::mt19937_64 noise_;
    std::mt19937_64 arrivals_;
    int offset_;
    double fraction_ = 0;
    double noise_lsb_;
    std::vector<Pulse> pulses_;
    std::vector<Fault> faults_;
    std::function<double(int64_t)> gain_;
    size_t first_live_ = 0;
    std::vector<int64_t> altered_;
    bool spare_ready_ = false;
    double spare_ = 0;
};

}  // namespace kp
