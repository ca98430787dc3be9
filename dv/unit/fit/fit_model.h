// Reference of the template fit for one event, in exact wide integers
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace fit {

using Wide = __int128;

constexpr int kPhases = 4;
constexpr int kEntries = 128;
constexpr int kBankWords = kPhases * kEntries;
constexpr int kStartMin = -64;
constexpr int kStartMax = 1023;
constexpr int kEndMax = 1023;
constexpr int kLengthMax = 128;
constexpr int kEndLag = 24;  // added to FIT_END in Emax and Eclose
constexpr int kFeatures = 4;
constexpr int kShortBits = 26;
constexpr int kPlaneShift = 30;
constexpr int kPlaneFeatureShift = 8;
constexpr int kEnergyShift = 16;

enum Feature { kFitA = 0, kFitB = 1, kFitEnergy = 2, kFitResidual = 3 };

struct Setting {
  bool enable = false;
  int start = 0;   // -64..1023
  int length = 0;  // 0..128, 1..128 when enabled
  int end() const { return start + length - 1; }
};

// s_setting: {FIT, FIT_LEN, FIT_START}
inline uint32_t pack(const Setting& s) {
  return (s.enable ? 1u << 20 : 0u) | (static_cast<uint32_t>(s.length & 0xff) << 12) |
         (static_cast<uint32_t>(s.start) & 0xfffu);
}

inline int32_t weight1(uint32_t word) { return static_cast<int16_t>(word & 0xffffu); }
inline int32_t weight2(uint32_t word) { return static_cast<int16_t>(word >> 16); }
inline uint32_t word_of(int32_t w1, int32_t w2) {
  return (static_cast<uint32_t>(w2) & 0xffffu) << 16 | (static_cast<uint32_t>(w1) & 0xffffu);
}

// Floor of a / 2^k, kept free of shifts of negative values
inline Wide floor_shift(Wide a, int k) {
  const Wide d = static_cast<Wide>(1) << k;
  Wide q = a / d;
  if (a % d != 0 && a < 0) --q;
  return q;
}

inline int64_t clamp(Wide value, int64_t low, int64_t high) {
  if (value < low) return low;
  if (value > high) return high;
  return static_cast<int64_t>(value);
}

struct Sums {
  int64_t c1 = 0;
  int64_t c2 = 0;
  int64_t energy = 0;
};

// y over the window and the words of the event's phase, entry i for sample i
inline Sums sums(const std::vector<int64_t>& y, const std::vector<uint32_t>& words) {
  Sums s;
  for (std::size_t i = 0; i < y.size(); ++i) {
    s.c1 += y[i] * weight1(words[i]);
    s.c2 += y[i] * weight2(words[i]);
    s.energy += y[i] * y[i];
  }
  return s;
}

struct Shortened {
  int shift = 0;
  int64_t c1 = 0;
  int64_t c2 = 0;
  Wide q = 0;
  Wide residual = 0;  // R
};

inline bool fits_short(Wide c) {
  const Wide half = static_cast<Wide>(1) << (kShortBits - 1);
  return c >= -half && c < half;
}

inline Shortened shorten(const Sums& s) {
  Shortened out;
  while (!fits_short(floor_shift(s.c1, out.shift)) || !fits_short(floor_shift(s.c2, out.shift)))
    ++out.shift;
  out.c1 = static_cast<int64_t>(floor_shift(s.c1, out.shift));
  out.c2 = static_cast<int64_t>(floor_shift(s.c2, out.shift));
  out.q = static_cast<Wide>(out.c1) * out.c1 + static_cast<Wide>(out.c2) * out.c2;
  const Wide scaled = out.q * (static_cast<Wide>(1) << (2 * out.shift));
  out.residual = static_cast<Wide>(s.energy) - floor_shift(scaled, kPlaneShift);
  return out;
}

// 2^30 (R - (E - (C1^2 + C2^2) / 2^30)), the shortening error of R scaled to an integer
inline Wide shortening_error(const Sums& s, const Shortened& r) {
  const Wide one = static_cast<Wide>(1) << kPlaneShift;
  return r.residual * one - static_cast<Wide>(s.energy) * one +
         static_cast<Wide>(s.c1) * s.c1 + static_cast<Wide>(s.c2) * s.c2;
}

struct Features {
  uint32_t value[kFeatures] = {0, 0, 0, 0};
};

inline Features features(const Sums& s) {
  constexpr int64_t kLow = INT32_MIN;
  constexpr int64_t kHigh = INT32_MAX;
  const Shortened r = shorten(s);
  Features f;
  auto feature = [](Wide value, int shift) {
    return static_cast<uint32_t>(clamp(floor_shift(value, shift), kLow, kHigh));
  };
  f.value[kFitA] = feature(s.c1, kPlaneFeatureShift);
  f.value[kFitB] = feature(s.c2, kPlaneFeatureShift);
  f.value[kFitEnergy] = feature(s.energy, kEnergyShift);
  f.value[kFitResidual] = feature(r.residual, kEnergyShift);
  return f;
}

// Which clamp a feature reached: -1 low, 1 high, 0 none
inline int clamped(const Sums& s, int feature) {
  Wide value = 0;
  switch (feature) {
    case kFitA: value = floor_shift(s.c1, kPlaneFeatureShift); break;
    case kFitB: value = floor_shift(s.c2, kPlaneFeatureShift); break;
    case kFitEnergy: value = floor_shift(s.energy, kEnergyShift); break;
    default: value = floor_shift(shorten(s).residual, kEnergyShift); break;
  }
  if (value < INT32_MIN) return -1;
  if (value > INT32_MAX) return 1;
  return 0;
}

}  // namespace fit
