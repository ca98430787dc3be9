// Reference of pile-up recovery inside the channel: the first PU_IN edge of an
// event, its recovery, and the features over the stream it reads
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>

#include "../fe/kp_fe_model.h"
#include "../recover/recover_model.h"
#include "kp_pu_model.h"

namespace kp {

struct RecoveryRef {
  bool has_edge = false;
  int64_t n = 0;
  int64_t p = 0;
  int64_t m = 0;
  recover::Outcome outcome;
};

// The first PU_IN edge of the event with trigger sample t and span [S, E]
inline RecoveryRef recovery_of(int64_t t, const PileupResult& pileup, const recover::Settings& settings,
                               const EdgeDetector& detector, int64_t last,
                               const std::function<void(int64_t, int64_t&, bool&)>& sample) {
  RecoveryRef ref;
  if (!pileup.has_span) return ref;
  const int64_t peak_from = t + std::min(pileup.span_first, 0);
  for (int64_t n = t + pileup.span_first; n <= t + pileup.span_last; ++n) {
    if (!detector.edge(n)) continue;
    int64_t p = n - 1;
    while (p >= peak_from && !detector.peak(p)) --p;
    if (p < peak_from) continue;
    ref.has_edge = true;
    ref.n = n;
    ref.p = p;
    ref.m = detector.level_before(n);
    break;
  }
  recover::Event event;
  event.t = t;
  event.settings = settings;
  event.has_edge = ref.has_edge;
  event.n = ref.n;
  event.p = ref.p;
  event.m = ref.m;
  event.last = last;
  ref.outcome = recover::evaluate(event, sample);
  return ref;
}

// The eight features, in feature-index order, of the event with trigger
// sample t over a stream y, with the gates and TOT_THR of its set
inline std::array<int64_t, 8> features_of(int64_t t, const ChannelConfig& config,
                                          const std::function<int64_t(int64_t)>& y) {
  constexpr int kTotWord = 10;
  constexpr int kPeakWindow = 5;
  auto enabled = [&](int w) { return config.gate_end[w] >= config.gate_start[w]; };
  const int64_t tot_level = 64 * static_cast<int64_t>(config.other[kTotWord] & 0x3fffu);
  std::array<int64_t, 8> f{};
  for (int gate = 0; gate < kPeakWindow; ++gate) {
    if (!enabled(gate)) continue;
    for (int64_t k = t + config.gate_start[gate]; k <= t + config.gate_end[gate]; ++k) {
      f[static_cast<size_t>(gate)] += y(k);
      if (gate == 0 && y(k) >= tot_level) ++f[7];
    }
  }
  if (enabled(kPeakWindow)) {
    const int64_t last = t + config.gate_end[kPeakWindow];
    const int64_t first = std::max<int64_t>(t + config.gate_start[kPeakWindow], last - 31);
    int64_t peak = y(first);
    int64_t at = first;
    for (int64_t k = first; k <= last; ++k) {
      if (y(k) > peak) {
        peak = y(k);
        at = k;
      }
    }
    if (peak > 0) {
      const int64_t low = recover::floor_div(peak * 26, 256);
      const int64_t high = recover::floor_div(peak * 230, 256);
      int64_t t10 = -1;
      int64_t t90 = -1;
      for (int64_t k = first; k <= at; ++k) {
        if (t10 < 0 && y(k) >= low) t10 = k;
        if (t90 < 0 && y(k) >= high) t90 = k;
      }
      f[5] = peak;
      f[6] = t90 - t10;
    }
  }
  return f;
}

}  // namespace kp
