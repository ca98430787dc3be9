// Lane stimulus for the channel testbenches: pulse streams and configurations
#pragma once

#include <cmath>
#include <random>

#include "kp_fe_model.h"

namespace kp {

constexpr int kYWidth = 21;
constexpr int kBaselineWidth = 20;
constexpr int kTimeWidth = 48;
constexpr uint64_t kTimeMask = (uint64_t{1} << kTimeWidth) - 1;

inline int64_t sign_extend(uint64_t value, int width) {
  const uint64_t top = uint64_t{1} << (width - 1);
  value &= (top << 1) - 1;
  return static_cast<int64_t>(value ^ top) - static_cast<int64_t>(top);
}

// Lane stimulus: baseline level, noise, two-exponential pulses, gaps and steps
struct StreamShape {
  double pulse_rate = 1.0 / 300;
  double amplitude_min = 60;
  double amplitude_max = 6000;
  double rise_min = 0.7;
  double rise_max = 4;
  double decay_min = 8;
  double decay_max = 120;
  double noise = 3;
  double level = 0;
  double gap_rate = 0;
  int gap_max = 100;
  double step_rate = 0;
  double step_max = 400;
  double ramp = 0;
};

class Stream {
 public:
  Stream(const StreamShape& shape, uint64_t seed) : shape_(shape), rng_(seed), level_(shape.level) {}

  // A pulse that starts at a given offset from the next sample
  void add_pulse(double delay, double amplitude) {
    Pulse pulse;
    pulse.start = static_cast<double>(index_) + delay;
    pulse.amplitude = amplitude;
    pulse.rise = uniform(shape_.rise_min, shape_.rise_max);
    pulse.decay = uniform(shape_.decay_min, shape_.decay_max);
    pulses_.push_back(pulse);
  }

  // A pulse of a given rise and decay, for shapes built of several exponentials
  void add_pulse(double delay, double amplitude, double rise, double decay) {
    pulses_.push_back(Pulse{static_cast<double>(index_) + delay, amplitude, rise, decay});
  }

  void step_level(double change) { level_ += change; }

  // Rise times of the pulses added from now on
  void set_rise(double low, double high) {
    shape_.rise_min = low;
    shape_.rise_max = high;
  }

  Sample next() {
    if (uniform(0, 1) < shape_.pulse_rate) {
      add_pulse(uniform(0, 1), uniform(shape_.amplitude_min, shape_.amplitude_max));
    }
    if (uniform(0, 1) < shape_.step_rate) level_ += uniform(-shape_.step_max, shape_.step_max);
    if (gap_left_ == 0 && uniform(0, 1) < shape_.gap_rate) {
      gap_left_ = 1 + static_cast<int>(rng_() % static_cast<uint64_t>(shape_.gap_max));
    }
    level_ += shape_.ramp;

    double value = level_ + shape_.noise * gaussian();
    const double now = static_cast<double>(index_);
    for (size_t i = 0; i < pulses_.size();) {
      const double age = now - pulses_[i].start;
      if (age > 12 * pulses_[i].decay) {
        pulses_[i] = pulses_.back();
        pulses_.pop_back();
        continue;
      }
      if (age > 0) {
        value +=
            pulses_[i].amplitude * (std::exp(-age / pulses_[i].decay) - std::exp(-age / pulses_[i].rise));
      }
      ++i;
    }

    Sample sample;
    long code = std::lround(value);
    sample.overrange = code > 8191 || code < -8192;
    if (code > 8191) code = 8191;
    if (code < -8192) code = -8192;
    sample.x = static_cast<int>(code);
    sample.valid = gap_left_ == 0;
    if (!sample.valid) {
      --gap_left_;
      sample.x = static_cast<int>(rng_() % 16384) - 8192;
      sample.overrange = (rng_() & 1) != 0;
    }
    ++index_;
    return sample;
  }

 private:
  struct Pulse {
    double start;
    double amplitude;
    double rise;
    double decay;
  };

  double uniform(double low, double high) {
    return low + (high - low) * (static_cast<double>(rng_() >> 11) / 9007199254740992.0);
  }
  double gaussian() {
    double sum = 0;
    for (int i = 0; i < 12; ++i) sum += uniform(0, 1);
    return sum - 6;
  }

  StreamShape shape_;
  std::mt19937_64 rng_;
  double level_;
  int gap_left_ = 0;
  int64_t index_ = 0;
  std::vector<Pulse> pulses_;
};

// A configuration drawn across the whole range of every field
inline ChannelConfig random_config(std::mt19937_64& rng) {
  auto pick = [&](uint64_t limit) { return static_cast<unsigned>(rng() % limit); };
  ChannelConfig config;
  config.other.resize(16);
  for (auto& word : config.other) word = static_cast<uint32_t>(rng());
  // Taken from a bit already drawn, so that the draws of the other fields stay as they were
  config.step_arm = (config.other[1] >> 31) != 0;
  config.freeze_half = ((config.other[1] >> 30) & 1) != 0;
  config.enable = pick(10) != 0;
  config.bl_log2 = pick(16);
  config.arm_thr = pick(20) == 0 ? 0 : 30 + pick(600);
  switch (pick(3)) {
    case 0:
      config.freeze_timeout = 0;
      break;
    case 1:
      config.freeze_timeout = 1 + pick(300);
      break;
    default:
      config.freeze_timeout = pick(4096);
      break;
  }
  switch (pick(3)) {
    case 0:
      config.tail_guard = 0;
      break;
    case 1:
      config.tail_guard = 1 + pick(40);
      break;
    default:
      config.tail_guard = pick(1024);
      break;
  }
  const unsigned corners[] = {0, 1, 32, 63};
  config.cfd_fraction = pick(3) == 0 ? corners[pick(4)] : pick(64);
  config.cfd_delay_field = pick(32);
  switch (pick(4)) {
    case 0:
      config.arm_timeout = pick(6);
      break;
    case 1:
      config.arm_timeout = pick(40);
      break;
    default:
      config.arm_timeout = pick(1024);
      break;
  }
  config.holdoff = pick(2) == 0 ? pick(100) : pick(2048);
  const int style = static_cast<int>(pick(6));
  for (int window = 0; window < ChannelConfig::kWindows; ++window) {
    if (style == 0 || pick(3) == 0) {
      // Disabled
      config.gate_start[window] = static_cast<int>(pick(1088)) - 63;
      config.gate_end[window] = config.gate_start[window] - 1 - static_cast<int>(pick(64));
      if (config.gate_end[window] < -2048) config.gate_end[window] = -2048;
    } else if (style == 1) {
      // Short spans right around the trigger
      config.gate_start[window] = -64;
      config.gate_end[window] = -64 + static_cast<int>(pick(12));
    } else {
      config.gate_start[window] = static_cast<int>(pick(200)) - 64;
      const int reach = pick(3) == 0 ? 1023 : 300;
      config.gate_end[window] =
          config.gate_start[window] +
          static_cast<int>(pick(static_cast<uint64_t>(reach - config.gate_start[window]) + 1));
    }
  }
  return config;
}

// Every window is disabled after reset
inline ChannelConfig reset_config() {
  ChannelConfig config;
  config.other.assign(16, 0);
  for (int window = 0; window < ChannelConfig::kWindows; ++window) config.gate_end[window] = -1;
  return config;
}

}  // namespace kp
