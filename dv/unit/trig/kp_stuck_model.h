// Reference of an event's own stuck verdict over its span (section Input faults)
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdlib>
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
  // The range, higher-bit and fold rules over the whole span
  bool by_whole = false;
  // The rules for a bit that sticks or comes free inside the span
  bool by_tail = false;
  bool by_saw = false;
  bool by_fall = false;
  bool by_spike = false;
  bool by_flat = false;
  bool inside() const { return by_tail || by_saw || by_fall || by_spike || by_flat; }
};

// Stuck to the end, sawtooth, sudden fall, spike and flat top over the judged
// samples (valid, without over-range) of a span, up to judged_end
inline SpanVerdict inside_stuck(const std::vector<Sample>& samples, const std::function<int64_t(int64_t)>& y,
                                int64_t first, int64_t last, int pu_thr, int64_t judged_end) {
  SpanVerdict verdict;
  if (pu_thr == 0) return verdict;
  const int64_t from = std::max<int64_t>(first, 0);
  const int64_t to = std::min(last, judged_end - 1);
  auto judged = [&](int64_t j) {
    if (j < from || j > to) return false;
    const Sample& sample = samples[static_cast<size_t>(j)];
    return sample.valid && !sample.overrange;
  };
  auto x = [&](int64_t j) { return samples[static_cast<size_t>(j)].x; };
  auto bit_of = [&](int64_t j, int i) { return (static_cast<unsigned>(x(j)) >> i) & 1u; };

  for (int i = 0; i < kStuckBits; ++i) {
    if ((2 << i) <= pu_thr) continue;

    // The judged samples from the last change of bit i to the end
    int64_t tail_from = -1;
    int64_t before = -1;
    for (int64_t j = from; j <= to; ++j) {
      if (!judged(j)) continue;
      if (before < 0 || bit_of(j, i) != bit_of(before, i)) tail_from = j;
      before = j;
    }
    if (tail_from >= 0) {
      int low = x(tail_from), high = x(tail_from);
      for (int64_t j = tail_from; j <= to; ++j) {
        if (!judged(j)) continue;
        low = std::min(low, x(j));
        high = std::max(high, x(j));
      }
      verdict.by_tail = verdict.by_tail || high - low > (2 << i);
    }

    // A fall and a later rise of 1/2 to 3/2 of 2^i with bit i held between
    auto sized = [&](int step) { return 4 * step > (2 << i) && 4 * step < (6 << i); };
    for (int64_t j = from + 1; j <= to; ++j) {
      if (!judged(j) || !judged(j - 1) || !sized(x(j - 1) - x(j))) continue;
      const unsigned held = bit_of(j - 1, i);
      for (int64_t k = j; k <= to; ++k) {
        if (judged(k) && bit_of(k, i) != held) break;
        if (k > j && judged(k) && judged(k - 1) && sized(x(k) - x(k - 1))) verdict.by_saw = true;
      }
    }
  }

  const int64_t threshold = pu_thr;
  for (int64_t j = from + 1; j <= to; ++j) {
    if (!judged(j) || !judged(j - 1)) continue;
    const int64_t fall = x(j - 1) - x(j);
    if (fall > threshold && 128 * fall > y(j - 1)) verdict.by_fall = true;
    if (j + 1 > to || !judged(j + 1)) continue;
    auto quiet = [&](int64_t k) { return y(k) >= -32 * threshold && y(k) < 32 * threshold; };
    const int64_t back = x(j) - x(j - 1);
    const int64_t ahead = x(j) - x(j + 1);
    const bool up = 8 * back > 5 * threshold && 8 * ahead > 5 * threshold;
    const bool down = -8 * back > 5 * threshold && -8 * ahead > 5 * threshold;
    if (quiet(j - 1) && quiet(j + 1) && (up || down)) verdict.by_spike = true;
  }

  // Eight judged samples more than 16*PU_THR high, the first seven within
  // PU_THR/4 of the last
  for (int64_t j = from + 7; j <= to; ++j) {
    bool flat = true;
    for (int64_t k = 0; k <= 7 && flat; ++k)
      flat = judged(j - k) && y(j - k) > 1024 * threshold && 4 * std::abs(x(j) - x(j - k)) < threshold;
    if (flat) verdict.by_flat = true;
  }
  verdict.stuck = verdict.inside();
  return verdict;
}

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
  SpanVerdict verdict = inside_stuck(samples, y, first, last, pu_thr, judged_end);
  verdict.by_step_only = by_step && !by_range;
  verdict.by_whole = by_range || by_step;
  verdict.stuck = by_range || by_step || verdict.inside();
  return verdict;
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
