// Reference of pile-up recovery for one event: the conditions, the decay test
// and the tail recursion, in plain integer arithmetic
#pragma once

#include <cstdint>
#include <vector>

namespace recover {

constexpr int kFractionBits = 16;
constexpr int64_t kFractionOne = int64_t{1} << kFractionBits;
constexpr int kFracBits = 6;  // 14.6 fixed point
constexpr int kCheckDistance = 32;

struct Settings {
  bool enable = false;
  int cut_back = 0;    // 0..15
  int fit_log2 = 0;    // 0..4
  int min = 0;         // 0..1023, from t
  int margin = 0;      // LSB
  uint32_t f[3] = {0, 0, 0};
  uint32_t r3 = 0;
  int check_margin = 0;  // LSB, 0 turns the decay test off
  uint32_t r32 = 0;
};

// The event as the engine sees it: trigger index, first pile-up edge n with
// the peak p that qualified it and the detector's lowest level m since p, and
// the last index of the span and peak window
struct Event {
  int64_t t = 0;
  Settings settings;
  bool has_edge = false;
  int64_t n = 0;
  int64_t p = 0;
  int64_t m = 0;
  int64_t last = 0;
};

struct Outcome {
  bool recovered = false;
  int64_t cut = 0;
  int64_t level = 0;
  int64_t check_level = 0;
  int64_t check_deviation = 0;  // A - floor(K * R32 / 2^16)
  bool decay_refused = false;   // every other condition holds
  std::vector<int64_t> z;  // z[c], z[c+1], ... to the last index
};

// Floor of a / b for b > 0, written out so as not to lean on shifts
inline int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if (a % b != 0 && a < 0) --q;
  return q;
}

// y and valid of every index; valid is false outside the stream
template <typename Sample>
Outcome evaluate(const Event& e, const Sample& sample) {
  Outcome out;
  if (!e.has_edge) return out;
  const Settings& s = e.settings;
  const int64_t length = int64_t{1} << s.fit_log2;
  const int64_t c = e.n - s.cut_back;
  out.cut = c;

  // Mean of the window from first, and whether every index in it is valid
  auto window = [&](int64_t first, int64_t& mean, bool& all_valid) {
    int64_t sum = 0;
    all_valid = true;
    for (int64_t k = first; k < first + length; ++k) {
      int64_t y = 0;
      bool valid = false;
      sample(k, y, valid);
      all_valid = all_valid && valid;
      sum += y;
    }
    mean = floor_div(sum, length);
  };

  int64_t level = 0;
  bool level_valid = false;
  window(c - length, level, level_valid);
  out.level = level;

  int64_t check_level = 0;
  bool check_valid = false;
  window(c - length - kCheckDistance, check_level, check_valid);
  out.check_level = check_level;
  out.check_deviation =
      level - floor_div(check_level * static_cast<int64_t>(s.r32), kFractionOne);

  const bool late_enough = c >= e.t + s.min;
  const bool peak_before = e.p < c - length;
  const bool falling = level <= e.m + (int64_t{s.margin} << kFracBits);
  const bool recoverable = s.enable && late_enough && peak_before && level_valid && falling;

  bool decay = true;
  if (s.check_margin != 0) {
    const bool peak_before_check = e.p < c - length - kCheckDistance;
    const int64_t deviation = out.check_deviation < 0 ? -out.check_deviation : out.check_deviation;
    decay = peak_before_check && check_valid && deviation <= (int64_t{s.check_margin} << kFracBits);
  }
  out.recovered = recoverable && decay;
  out.decay_refused = recoverable && !decay;
  if (!out.recovered) return out;

  for (int64_t k = c; k <= e.last; ++k) {
    const int64_t j = k - c;
    int64_t z;
    if (j < 3) {
      z = floor_div(level * static_cast<int64_t>(s.f[j]), kFractionOne);
    } else {
      z = floor_div(out.z[static_cast<size_t>(j - 3)] * static_cast<int64_t>(s.r3), kFractionOne);
    }
    out.z.push_back(z);
  }
  return out;
}

}  // namespace recover
