// Reference of the lane fault detectors, per sample index
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <vector>

#include "kp_lane_stimulus.h"

namespace kp {

// Fault settings live in the words the conditioning model does not name
struct FaultConfig {
  static constexpr int kDriftWord = 12;
  static constexpr int kReferenceWord = 13;
  static constexpr int kFaultWord = 15;

  unsigned drift_dist = 0;
  unsigned drift_slope = 0;
  int bl_ref = 0;
  bool capture = false;
  unsigned ovr_run_limit = 0;
  unsigned stuck_window = 0;

  static FaultConfig of(const ChannelConfig& config) {
    Bits words = config.other;
    words.resize(16, 0);
    FaultConfig fault;
    fault.drift_dist = words[kDriftWord] & 0xffffu;
    fault.drift_slope = words[kDriftWord] >> 16;
    fault.bl_ref = static_cast<int>(sign_extend(words[kReferenceWord] & 0xfffffu, 20));
    fault.capture = (words[kReferenceWord] >> 31) != 0;
    fault.ovr_run_limit = words[kFaultWord] & 0xffu;
    fault.stuck_window = (words[kFaultWord] >> 8) & 0xffffu;
    return fault;
  }

  void apply(ChannelConfig& config) const {
    config.other.resize(16, 0);
    config.other[kDriftWord] = (drift_dist & 0xffffu) | (drift_slope << 16);
    config.other[kReferenceWord] = (static_cast<uint32_t>(bl_ref) & 0xfffffu) | (capture ? 0x80000000u : 0u);
    config.other[kFaultWord] = (ovr_run_limit & 0xffu) | ((stuck_window & 0xffffu) << 8);
  }
};

// Holds one converter bit of a sample at the given value
inline void force_bit(Sample& sample, int bit, bool value) {
  unsigned code = static_cast<unsigned>(sample.x) & 0x3fffu;
  code = value ? (code | (1u << bit)) : (code & ~(1u << bit));
  sample.x = static_cast<int>(sign_extend(code, 14));
}

// Span length over the five enabled gates, 0 when none is enabled
inline int64_t span_length(const ChannelConfig& config) {
  int low = 0;
  int high = 0;
  bool any = false;
  for (int gate = 0; gate < 5; ++gate) {
    if (config.gate_end[gate] < config.gate_start[gate]) continue;
    low = any ? std::min(low, config.gate_start[gate]) : config.gate_start[gate];
    high = any ? std::max(high, config.gate_end[gate]) : config.gate_end[gate];
    any = true;
  }
  return any ? high - low + 1 : 0;
}

// Stuck-bit windows and over-range runs on the raw lane
class LaneFaultModel {
 public:
  // Stuck bits judged at the end of a window that closes with sample n. A full
  // window closes only on a sample that is not over the arm threshold.
  unsigned stuck(const Sample& sample, const FaultConfig& fault, bool take, bool over) {
    if (take || fault.stuck_window == 0) count_ = 0;
    if (fault.stuck_window == 0 || !sample.valid) return 0;
    const unsigned code = static_cast<unsigned>(sample.x) & 0x3fffu;
    if (count_ == 0) {
      all_ones_ = code;
      any_one_ = code;
      low_ = sample.x;
      high_ = sample.x;
    } else {
      all_ones_ &= code;
      any_one_ |= code;
      low_ = std::min(low_, sample.x);
      high_ = std::max(high_, sample.x);
    }
    if (count_ < fault.stuck_window) ++count_;
    if (count_ < fault.stuck_window || over) return 0;
    count_ = 0;
    const unsigned moved = all_ones_ ^ any_one_;
    unsigned mask = 0;
    for (int bit = 0; bit <= 12; ++bit) {
      const bool constant = ((moved >> bit) & 1u) == 0;
      const bool wide = high_ - low_ > (2 << bit);
      const bool higher = (moved >> (bit + 1)) != 0;
      if (constant && (wide || higher)) mask |= 1u << bit;
    }
    ++windows_;
    return mask;
  }

  // Over-range run longer than the limit at sample n
  bool over_range_run(const Sample& sample, const FaultConfig& fault) {
    run_ = (sample.valid && sample.overrange) ? run_ + 1 : 0;
    return fault.ovr_run_limit != 0 && run_ > fault.ovr_run_limit;
  }

  int64_t windows() const { return windows_; }

 private:
  unsigned count_ = 0;
  unsigned all_ones_ = 0;
  unsigned any_one_ = 0;
  int low_ = 0;
  int high_ = 0;
  int64_t run_ = 0;
  int64_t windows_ = 0;
};

// Drift verdict for a trigger at index n. The caller gives per index the
// baseline in effect, the updates in effect so far and the values they
// replaced, RUN, and the index of the last take.
struct DriftInputs {
  std::vector<int> baseline;
  std::vector<int64_t> applied;
  std::vector<int> replaced;
  std::vector<bool> run;
};

inline bool drift(const DriftInputs& in, int64_t n, int64_t last_take, const ChannelConfig& config) {
  const FaultConfig fault = FaultConfig::of(config);
  const int b = in.baseline[static_cast<size_t>(n)];

  int reference = fault.bl_ref;
  if (fault.capture) {
    reference = 0;
    for (int64_t w = n; w >= 0; --w) {
      const bool before = w > 0 && in.run[static_cast<size_t>(w - 1)];
      if (in.run[static_cast<size_t>(w)] && !before) {
        reference = in.baseline[static_cast<size_t>(w)];
        break;
      }
    }
  }
  if (fault.drift_dist != 0 && std::llabs(int64_t{b} - reference) > fault.drift_dist) return true;

  // Updates made since the take at j apply from j + 4
  const int64_t applied = in.applied[static_cast<size_t>(n)];
  const int64_t before_take = last_take < 0 ? 0 : in.applied[static_cast<size_t>(last_take + 3)];
  if (fault.drift_slope == 0 || applied - before_take < 8) return false;
  const int64_t change = std::llabs(int64_t{b} - in.replaced[static_cast<size_t>(applied - 8)]);
  const int64_t scaled = floor_div_pow2(change * span_length(config), config.block_log2() + 3);
  return scaled > fault.drift_slope;
}

}  // namespace kp
