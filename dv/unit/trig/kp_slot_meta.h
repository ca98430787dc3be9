// Fields of the slot metadata bus as the channel testbenches read them
#pragma once

#include "kp_tb.h"

namespace kp {

constexpr int kMetaWidth = 71;
constexpr int kMetaTime = 0;
constexpr int kMetaFine = 48;
constexpr int kMetaReason = 54;
constexpr int kMetaLed = 70;

inline uint64_t meta_field(const Bits& meta, int slot, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int at = slot * kMetaWidth + lsb + bit;
    value |= static_cast<uint64_t>((meta[static_cast<size_t>(at / 32)] >> (at % 32)) & 1u) << bit;
  }
  return value;
}

}  // namespace kp
