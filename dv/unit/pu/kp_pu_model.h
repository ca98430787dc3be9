// Reference of the pile-up inspector, from section Pile-up inspector
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

namespace kp {

// Settings an event latches at its trigger
struct PileupSettings {
  bool gate_enabled[5] = {false, false, false, false, false};
  int gate_start[5] = {0, 0, 0, 0, 0};
  int gate_end[5] = {0, 0, 0, 0, 0};
  unsigned pre_window = 0;
  unsigned post_window = 0;
  unsigned threshold = 0;  // PU_THR, LSB
  unsigned shift_limit = 0;
  // The fit window of the bank the trigger latched, when its fit is on
  bool fit_on = false;
  int fit_start = 0;
  int fit_end = 0;
};

struct PileupResult {
  bool pu_pre = false;
  bool pu_in = false;
  bool pu_post = false;
  bool shift = false;
  bool abstain = true;
  int field = -32768;
  int64_t mean = 0;
  // Where the verdicts fall, as offsets from the trigger sample
  bool has_span = false;
  int span_first = 0;
  int span_last = 0;
};

// The edge detector, one per channel, over every index
class EdgeDetector {
 public:
  // Feeds index n with the threshold in effect for it
  void step(int64_t y, bool valid, unsigned threshold) {
    bool edge = false;
    bool steep = false;
    bool peak = false;
    const int64_t step = int64_t{64} * threshold;
    const int64_t back = back_[static_cast<size_t>(size() % kBack)];
    levels_.push_back(level_);
    if (threshold == 0) {
      rising_ = false;
      level_ = 0;
    } else if (valid) {
      if (!rising_) {
        if (y >= level_ + step) {
          edge = true;
          steep = back < level_ + step / 2;
          rising_ = true;
          level_ = y;
        } else {
          level_ = std::max<int64_t>(0, std::min(level_, y));
        }
      } else {
        if (y <= level_ - step) {
          peak = true;
          rising_ = false;
          level_ = std::max<int64_t>(0, y);
        } else {
          level_ = std::max(level_, y);
        }
      }
    }
    back_[static_cast<size_t>(size() % kBack)] = valid ? y : 0;
    edges_.push_back(edge);
    steeps_.push_back(steep);
    peaks_.push_back(peak);
  }

  bool edge(int64_t n) const { return n >= 0 && n < size() && edges_[static_cast<size_t>(n)]; }
  bool peak(int64_t n) const { return n >= 0 && n < size() && peaks_[static_cast<size_t>(n)]; }
  bool steep(int64_t n) const { return edge(n) && steeps_[static_cast<size_t>(n)]; }
  // The reference r as it stood just before index n
  int64_t level_before(int64_t n) const { return levels_[static_cast<size_t>(n)]; }
  int64_t size() const { return static_cast<int64_t>(edges_.size()); }

  bool any_edge(int64_t first, int64_t last) const {
    for (int64_t n = first; n <= last; ++n) {
      if (edge(n)) return true;
    }
    return false;
  }

  bool any_steep(int64_t first, int64_t last) const {
    for (int64_t n = first; n <= last; ++n) {
      if (steep(n)) return true;
    }
    return false;
  }

 private:
  // y of the last four indices, 0 where not valid and before the first
  static constexpr int64_t kBack = 4;
  std::array<int64_t, kBack> back_{};
  bool rising_ = false;
  int64_t level_ = 0;
  std::vector<bool> edges_;
  std::vector<bool> steeps_;
  std::vector<bool> peaks_;
  std::vector<int64_t> levels_;
};

// Verdicts of one event with trigger sample t. y and valid give the
// conditioned stream, which must reach t + E + 18.
template <typename Y, typename Valid>
PileupResult judge_event(int64_t t, const PileupSettings& s, const EdgeDetector& detector, Y y,
                         Valid valid) {
  PileupResult r;
  int first = 0;
  int last = 0;
  auto join = [&](int start, int end) {
    if (!r.has_span || start < first) first = start;
    if (!r.has_span || end > last) last = end;
    r.has_span = true;
  };
  for (int g = 0; g < 5; ++g) {
    if (s.gate_enabled[g]) join(s.gate_start[g], s.gate_end[g]);
  }
  if (s.fit_on) join(s.fit_start, s.fit_end);
  if (!r.has_span) return r;
  r.span_first = first;
  r.span_last = last;
  const int64_t g0 = t + first;
  const int64_t g1 = t + last;

  r.pu_pre = s.pre_window != 0 && detector.any_edge(g0 - s.pre_window, g0 - 1);

  for (int64_t n = g0; n <= g1 && !r.pu_in; ++n) {
    if (!detector.edge(n)) continue;
    for (int64_t p = t + std::min(first, 0); p <= n - 1; ++p) {
      if (detector.peak(p)) {
        r.pu_in = true;
        break;
      }
    }
  }

  r.pu_post = s.post_window != 0 && detector.any_edge(g1 + 1, g1 + s.post_window);

  int64_t sum = 0;
  bool gap = false;
  for (int64_t n = g1 + 1; n <= g1 + 16; ++n) {
    sum += y(n);
    gap = gap || !valid(n);
  }
  // Floor division by 16
  r.mean = sum >= 0 ? sum / 16 : -((-sum + 15) / 16);
  r.abstain = s.threshold == 0 || gap || detector.any_steep(g1 + 1, g1 + 18);
  if (r.abstain) {
    r.field = -32768;
    r.shift = false;
  } else {
    r.field = static_cast<int>(std::max<int64_t>(-32767, std::min<int64_t>(32767, r.mean)));
    r.shift = s.shift_limit != 0 &&
              (r.mean > static_cast<int64_t>(s.shift_limit) || r.mean < -static_cast<int64_t>(s.shift_limit));
  }
  return r;
}

}  // namespace kp
