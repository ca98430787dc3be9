// Reference of an event's own stuck verdict over its span (section Input faults)
#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <vector>

#include "../fe/kp_fe_model.h"

namespace kp {

constexpr int kStuckBits = 13;
constexpr int kHoldWindow = 32;

struct SpanVerdict {
  bool stuck = false;
  bool by_step_only = false;
  bool by_span = false;
  bool by_hold = false;
};

// The per-event rule over the valid samples of a span: the range, a higher
// bit, and with a nonzero pile-up threshold the two steps. y gives the
// conditioned sample. Only indices before judged_end count, which is the cut
// of a recovered event and one past the span otherwise.
inline SpanVerdict span_stuck(const std::vector<Sample>& samples, const std::function<int64_t(int64_t)>& y,
                              int64_t first, int64_t last, int pu_thr, int64_t judged_end) {
  bool any = false;
  unsigned all_and = 0, all_or = 0;
  int low = 0, high = 0;
  int fall = 0;
  int dip_rise = 0;
  for (int64_t j = std::max<int64_t>(first, 0); j <= std::min(last, judged_end - 1); ++j) {
    const Sample& sample = samples[static_cast<size_t>(j)];
    if (!sample.valid) continue;
    const Sample& before = samples[static_cast<size_t>(std::max<int64_t>(j - 1, 0))];
    if (pu_thr != 0 && j > first && j > 0 && before.valid) {
      fall = std::max(fall, before.x - sample.x);
      if (y(j - 1) < -32 * static_cast<int64_t>(pu_thr)) dip_rise = std::max(dip_rise, sample.x - before.x);
    }
    const unsigned bits = static_cast<unsigned>(sample.x) & 0x3fffu;
    all_and = any ? (all_and & bits) : bits;
    all_or = any ? (all_or | bits) : bits;
    low = any ? std::min(low, sample.x) : sample.x;
    high = any ? std::max(high, sample.x) : sample.x;
    any = true;
  }
  const unsigned moved = all_and ^ all_or;
  bool by_range = false;
  bool by_step = false;
  for (int i = 0; any && i < kStuckBits; ++i) {
    if (moved & (1u << i)) continue;
    by_range = by_range || high - low > (2 << i) || (moved >> (i + 1)) != 0;
    by_step = by_step || 2 * fall > (1 << i) || 2 * dip_rise > (1 << i);
  }
  return SpanVerdict{by_range || by_step, by_step && !by_range};
}

// The hold window: some 32 consecutive valid samples clear of over-range keep
// a low bit while a higher bit changes between two of them, and end from the
// first sample of the span to 31 after its last
inline bool hold_stuck(const std::vector<Sample>& samples, int64_t first, int64_t last, int noise_bits) {
  const int64_t end_max = std::min<int64_t>(last + kHoldWindow - 1, static_cast<int64_t>(samples.size()) - 1);
  for (int64_t end = std::max<int64_t>(first, kHoldWindow - 1); end <= end_max; ++end) {
    bool clean = true;
    for (int64_t j = end - kHoldWindow + 1; j <= end && clean; ++j) {
      const Sample& sample = samples[static_cast<size_t>(j)];
      clean = sample.valid && !sample.overrange;
    }
    for (int i = 0; clean && i < noise_bits; ++i) {
      bool held = true;
      bool higher = false;
      for (int64_t j = end - kHoldWindow + 2; j <= end; ++j) {
        const unsigned now = static_cast<unsigned>(samples[static_cast<size_t>(j)].x) & 0x3fffu;
        const unsigned before = static_cast<unsigned>(samples[static_cast<size_t>(j - 1)].x) & 0x3fffu;
        held = held && ((now ^ before) >> i & 1u) == 0;
        higher = higher || (now >> (i + 1)) != (before >> (i + 1));
      }
      if (held && higher) return true;
    }
  }
  return false;
}

}  // namespace kp
