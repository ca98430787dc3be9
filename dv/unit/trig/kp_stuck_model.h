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
  bool by_offset = false;
  bool by_shelf = false;
  bool by_flat_fall = false;
  bool by_flat_spike = false;
  bool by_concave = false;
  bool by_kink = false;
  bool by_below = false;
  bool by_baseline_fall = false;
  bool by_flat_rise = false;
  bool by_odd_fall = false;
  bool by_offset_before = false;
  bool inside() const { return inside_count() > 0; }
  int inside_count() const {
    return by_tail + by_saw + by_fall + by_spike + by_flat + by_offset + by_shelf + by_flat_fall +
           by_flat_spike + by_concave + by_kink + by_below + by_baseline_fall + by_flat_rise + by_odd_fall +
           by_offset_before;
  }
};

// The sixteen rules for a bit that sticks or comes free inside the span of the
// event triggered at sample t. They read the judged samples (valid, without
// over-range) of the span cut at judged_end, and every index a rule names
// must lie in that cut span.
inline SpanVerdict inside_stuck(const std::vector<Sample>& samples, const std::function<int64_t(int64_t)>& y,
                                int64_t t, int64_t first, int64_t last, int pu_thr, int64_t judged_end) {
  SpanVerdict verdict;
  if (pu_thr == 0) return verdict;
  const int64_t from = std::max<int64_t>(first, 0);
  const int64_t to = std::min(last, judged_end - 1);
  const int64_t threshold = pu_thr;
  auto judged = [&](int64_t j) {
    if (j < from || j > to) return false;
    const Sample& sample = samples[static_cast<size_t>(j)];
    return sample.valid && !sample.overrange;
  };
  auto x = [&](int64_t j) { return static_cast<int64_t>(samples[static_cast<size_t>(j)].x); };
  auto bit_of = [&](int64_t j, int i) { return (static_cast<unsigned>(x(j)) >> i) & 1u; };

  // Flat: every index judged and a range under half the threshold
  auto flat = [&](int64_t low_index, int64_t high_index) {
    int64_t low = 0, high = 0;
    for (int64_t j = low_index; j <= high_index; ++j) {
      if (!judged(j)) return false;
      low = j == low_index ? x(j) : std::min(low, x(j));
      high = j == low_index ? x(j) : std::max(high, x(j));
    }
    return 2 * (high - low) < threshold;
  };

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
      int64_t low = x(tail_from), high = x(tail_from);
      for (int64_t j = tail_from; j <= to; ++j) {
        if (!judged(j)) continue;
        low = std::min(low, x(j));
        high = std::max(high, x(j));
      }
      verdict.by_tail = verdict.by_tail || high - low > (2 << i);
    }

    // Two steps of 1/2 to 3/2 of 2^i, opposite in sign, with bit i held
    // between; a rise comes first only where it turns the signal back up
    auto sized = [&](int64_t step) {
      const int64_t size = std::abs(step);
      return 4 * size > (int64_t{2} << i) && 4 * size < (int64_t{6} << i);
    };
    auto step_at = [&](int64_t j) { return x(j) - x(j - 1); };
    for (int64_t j = from + 1; j <= to && !verdict.by_saw; ++j) {
      if (!judged(j) || !judged(j - 1) || !sized(step_at(j))) continue;
      const bool rise = step_at(j) > 0;
      if (rise && !(judged(j - 2) && x(j - 2) > x(j - 1) && y(j - 1) > 32 * threshold)) continue;
      const unsigned held = bit_of(j - 1, i);
      for (int64_t k = j; k <= to; ++k) {
        if (judged(k) && bit_of(k, i) != held) break;
        if (k == j || !judged(k) || !judged(k - 1) || !sized(step_at(k))) continue;
        if ((step_at(k) > 0) != rise) verdict.by_saw = true;
      }
    }
  }

  // Sudden fall and spike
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

  // Flat top: eight judged samples more than 16*PU_THR high, the first seven
  // within PU_THR/4 of the last
  for (int64_t j = from + 7; j <= to; ++j) {
    bool level = true;
    for (int64_t k = 0; k <= 7 && level; ++k)
      level = judged(j - k) && y(j - k) > 1024 * threshold && 4 * std::abs(x(j) - x(j - k)) < threshold;
    if (level) verdict.by_flat = true;
  }

  // Offset start over the judged samples up to t - 5
  int64_t count = 0, sum = 0, low = 0, high = 0;
  for (int64_t j = from; j <= std::min(to, t - 5); ++j) {
    if (!judged(j)) continue;
    low = count == 0 ? x(j) : std::min(low, x(j));
    high = count == 0 ? x(j) : std::max(high, x(j));
    sum += y(j);
    ++count;
  }
  verdict.by_offset = count > 0 && 2 * (high - low) < threshold &&
                      (sum > 16 * count * threshold || sum < -16 * count * threshold);

  // Shelf: a step from below PU_THR/2 onto eight flat samples above PU_THR
  for (int64_t a = from + 1; a + 7 <= to && !verdict.by_shelf; ++a) {
    if (!judged(a - 1) || y(a - 1) >= 32 * threshold || !flat(a, a + 7)) continue;
    bool raised = true;
    for (int64_t j = a; j <= a + 7 && raised; ++j) raised = y(j) > 64 * threshold;
    verdict.by_shelf = raised;
  }

  // Fall between eight flat samples and four
  for (int64_t j = from + 8; j + 3 <= to && !verdict.by_flat_fall; ++j) {
    verdict.by_flat_fall = flat(j - 8, j - 1) && flat(j, j + 3) && 8 * (x(j - 1) - x(j)) > 5 * threshold;
  }

  // Spike between flats, one to eight samples wide. From three samples up a
  // lift must also leave the four after no higher than the four before.
  for (int width = 1; width <= 8; ++width) {
    for (int64_t j = from + 4; j + width + 3 <= to && !verdict.by_flat_spike; ++j) {
      if (!flat(j - 4, j - 1) || !flat(j + width, j + width + 3)) continue;
      int64_t group_low = x(j - 4), group_high = x(j - 4);
      for (int64_t k = j - 4; k <= j + width + 3; ++k) {
        if (k >= j && k < j + width) continue;
        group_low = std::min(group_low, x(k));
        group_high = std::max(group_high, x(k));
      }
      bool up = true, down = true;
      for (int64_t m = j; m < j + width; ++m) {
        up = up && judged(m) && 8 * (x(m) - group_high) > 3 * threshold;
        down = down && judged(m) && 8 * (group_low - x(m)) > 3 * threshold;
      }
      if (up && width >= 3) {
        int64_t high_before = x(j - 4), high_after = x(j + width);
        for (int k = 1; k <= 3; ++k) {
          high_before = std::max(high_before, x(j - 4 + k));
          high_after = std::max(high_after, x(j + width + k));
        }
        up = high_after <= high_before;
      }
      verdict.by_flat_spike = up || down;
    }
  }

  // Concave fall and kink after the first largest judged sample
  int64_t peak = -1;
  for (int64_t j = from; j <= to; ++j) {
    if (judged(j) && (peak < 0 || x(j) > x(peak))) peak = j;
  }
  for (int64_t j = peak + 3; peak >= 0 && j <= peak + 18 && !verdict.by_concave; ++j) {
    verdict.by_concave =
        judged(j - 1) && judged(j) && judged(j + 1) && x(j - 1) + x(j + 1) - 2 * x(j) < -threshold;
  }
  for (int64_t j = peak + 3; peak >= 0 && j <= peak + 18 && !verdict.by_kink; ++j) {
    bool all = true;
    for (int64_t k = j - 2; k <= j + 2 && all; ++k) all = judged(k);
    if (!all) continue;
    const int64_t fourth = x(j - 2) - 4 * x(j - 1) + 6 * x(j) - 4 * x(j + 1) + x(j + 2);
    verdict.by_kink = fourth > 4 * threshold || fourth < -4 * threshold;
  }

  // Below the baseline, and a fall onto it
  for (int64_t j = from; j <= to; ++j) {
    if (!judged(j)) continue;
    if (y(j) < -40 * threshold) verdict.by_below = true;
    if (judged(j - 1) && 8 * (x(j - 1) - x(j)) > 5 * threshold && y(j) < 32 * threshold) {
      verdict.by_baseline_fall = true;
    }
  }

  // Rise between eight flat samples and sixteen
  for (int64_t j = from + 8; j + 15 <= to && !verdict.by_flat_rise; ++j) {
    verdict.by_flat_rise = 8 * (x(j) - x(j - 1)) > 5 * threshold && flat(j - 8, j - 1) && flat(j, j + 15);
  }

  // Odd fall: a step 5/8 of the threshold below the mean of the eight steps
  // around it, which keep within half the threshold of each other
  for (int64_t j = from + 5; j + 4 <= to && !verdict.by_odd_fall; ++j) {
    bool all = true;
    for (int64_t k = j - 5; k <= j + 4 && all; ++k) all = judged(k);
    if (!all) continue;
    int64_t low = x(j - 4) - x(j - 5), high = low, sum = 0;
    for (int64_t k = j - 4; k <= j + 4; ++k) {
      if (k == j) continue;
      const int64_t step = x(k) - x(k - 1);
      low = std::min(low, step);
      high = std::max(high, step);
      sum += step;
    }
    verdict.by_odd_fall = 2 * (high - low) < threshold && 8 * (x(j) - x(j - 1)) < sum - 5 * threshold;
  }

  // Offset of the three samples from t - 7 to t - 5
  if (flat(t - 7, t - 5)) {
    const int64_t sum = y(t - 7) + y(t - 6) + y(t - 5);
    verdict.by_offset_before = sum > 48 * threshold || sum < -48 * threshold;
  }

  verdict.stuck = verdict.inside();
  return verdict;
}

// The per-event rule over the valid samples of a span: the range, a higher
// bit, and with a nonzero pile-up threshold the two steps. y gives the
// conditioned sample. Only indices before judged_end count, which is the cut
// of a recovered event and one past the span otherwise.
inline SpanVerdict span_stuck(const std::vector<Sample>& samples, const std::function<int64_t(int64_t)>& y,
                              int64_t t, int64_t first, int64_t last, int pu_thr, int64_t judged_end) {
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
  SpanVerdict verdict = inside_stuck(samples, y, t, first, last, pu_thr, judged_end);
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
