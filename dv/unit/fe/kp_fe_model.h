// Reference of the conditioned signal and the baseline restorer, per sample index
#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <vector>

#include "kp_tb.h"

namespace kp {

// Channel registers that conditioning and trigger read
struct ChannelConfig {
  static constexpr int kWindows = 6;  // five gates and the peak window

  bool enable = false;
  unsigned bl_log2 = 4;
  unsigned tail_guard = 0;
  unsigned arm_thr = 0;
  unsigned freeze_timeout = 0;
  bool step_arm = false;
  bool freeze_half = false;
  unsigned cfd_fraction = 0;
  unsigned cfd_delay_field = 0;  // delay minus one
  unsigned arm_timeout = 0;
  unsigned holdoff = 0;
  int gate_start[kWindows] = {0, 0, 0, 0, 0, 0};
  int gate_end[kWindows] = {0, 0, 0, 0, 0, 0};
  Bits other;  // the 16 register words the channel does not read here

  int threshold() const { return arm_thr == 0 ? 1 : static_cast<int>(arm_thr); }
  int block_log2() const {
    if (bl_log2 < 4) return 4;
    if (bl_log2 > 10) return 10;
    return static_cast<int>(bl_log2);
  }
  int cfd_delay() const { return static_cast<int>(cfd_delay_field) + 1; }
  int timeout() const { return arm_timeout == 0 ? 1 : static_cast<int>(arm_timeout); }

  // Largest end offset of the enabled windows, -64 when none is enabled
  int end_max() const {
    int best = -64;
    for (int window = 0; window < kWindows; ++window) {
      if (gate_end[window] >= gate_start[window] && gate_end[window] > best) best = gate_end[window];
    }
    return best;
  }

  // Register words in the order of the channel page, fields at their places
  Bits pack() const {
    Bits words = other;
    words.resize(std::max<size_t>(16, other.size()), 0);
    auto field = [&](int word, int lsb, int width, uint32_t value) {
      const uint32_t mask = ((width == 32) ? 0xffffffffu : ((1u << width) - 1u)) << lsb;
      words[word] = (words[word] & ~mask) | ((value << lsb) & mask);
    };
    field(0, 0, 1, enable);
    field(0, 4, 4, bl_log2);
    field(0, 16, 10, tail_guard);
    field(1, 0, 14, arm_thr);
    field(1, 16, 12, freeze_timeout);
    field(1, 30, 1, freeze_half);
    field(1, 31, 1, step_arm);
    field(2, 0, 6, cfd_fraction);
    field(2, 8, 5, cfd_delay_field);
    field(3, 0, 10, arm_timeout);
    field(3, 16, 11, holdoff);
    for (int window = 0; window < kWindows; ++window) {
      field(4 + window, 0, 12, static_cast<uint32_t>(gate_start[window]) & 0xfffu);
      field(4 + window, 16, 12, static_cast<uint32_t>(gate_end[window]) & 0xfffu);
      field(4 + window, 31, 1, gate_end[window] >= gate_start[window] ? 1u : 0u);
    }
    return words;
  }
};

// Lane sample at the port
struct Sample {
  int x = 0;  // 14-bit two's complement
  bool valid = false;
  bool overrange = false;
};

inline int64_t floor_div_pow2(int64_t value, int log2) {
  const int64_t divisor = int64_t{1} << log2;
  int64_t quotient = value / divisor;
  if ((value % divisor) != 0 && value < 0) --quotient;
  return quotient;
}

// Conditioning of one channel. The caller gives each index its sample, its
// configuration and whether the trigger has the channel inside an event; the
// model keeps the histories the spec's windows look back over.
class FeModel {
 public:
  // Baseline in effect for sample n, and the conditioned value
  int baseline_for(int64_t n) {
    while (!updates_.empty() && updates_.front().first <= n) {
      replaced_.push_back(baseline_);
      baseline_ = updates_.front().second;
      updates_.pop_front();
    }
    return baseline_;
  }

  // First half of an index: y[n] and whether it is over the arm threshold or
  // under half of it
  void condition(int64_t n, const Sample& sample, const ChannelConfig& config) {
    const int b = baseline_for(n);
    const int64_t y = sample.valid ? int64_t{64} * sample.x - b : 0;
    samples_.push_back(sample);
    y_.push_back(y);
    const bool over = sample.valid && y >= int64_t{64} * config.threshold();
    over_.push_back(over);
    quiet_.push_back(sample.valid && y < int64_t{32} * config.threshold());
    const int64_t freeze_level = int64_t{config.freeze_half ? 32 : 64} * config.threshold();
    if (sample.valid && y >= freeze_level) last_over_ = n;
    baseline_at_.push_back(b);
  }

  // Second half: the busy verdict and the restorer step, after a restart when
  // the index takes a new set
  void restore(int64_t n, bool inside_event, const ChannelConfig& config, bool restart) {
    if (restart) {
      sum_ = 0;
      count_ = 0;
    }

    // Level freeze: some index in [n - HOLDOFF, n] over the threshold
    const bool condition = last_over_ >= 0 && last_over_ >= n - static_cast<int64_t>(config.holdoff);
    freeze_run_ = condition ? freeze_run_ + 1 : 0;
    const bool freeze = condition && freeze_run_ <= static_cast<int64_t>(config.freeze_timeout);
    freeze_.push_back(freeze);
    busy_.push_back(!samples_[n].valid || inside_event || freeze);

    // Block average of quiet samples, taken 16 indices late
    const int64_t m = n - 16;
    if (m >= 0) {
      bool quiet = true;
      for (int64_t j = m; j <= n; ++j) quiet = quiet && !busy_[j];
      if (quiet) {
        sum_ += samples_[m].x;
        ++count_;
        const int k = config.block_log2();
        if (count_ == (int64_t{1} << k)) {
          const int value = static_cast<int>(floor_div_pow2(sum_ * 64, k));
          updates_.push_back({n + 4, value});
          sum_ = 0;
          count_ = 0;
          ++blocks_;
        }
      }
    }
  }

  int64_t y(int64_t n) const { return n < 0 ? 0 : y_[n]; }
  bool over(int64_t n) const { return n >= 0 && over_[n]; }
  bool quiet(int64_t n) const { return n >= 0 && quiet_[n]; }
  bool busy(int64_t n) const { return busy_[n]; }
  bool freeze(int64_t n) const { return freeze_[n]; }
  int baseline_at(int64_t n) const { return baseline_at_[n]; }
  const Sample& sample(int64_t n) const { return samples_[n]; }
  // Updates in effect so far and the baselines they replaced, in order
  int64_t applied() const { return static_cast<int64_t>(replaced_.size()); }
  const std::vector<int>& replaced() const { return replaced_; }
  int64_t blocks() const { return blocks_; }

 private:
  int baseline_ = 0;
  std::deque<std::pair<int64_t, int>> updates_;
  std::vector<int> replaced_;
  int64_t sum_ = 0;
  int64_t count_ = 0;
  int64_t freeze_run_ = 0;
  int64_t last_over_ = -1;
  int64_t blocks_ = 0;
  std::vector<Sample> samples_;
  std::vector<int64_t> y_;
  std::vector<bool> over_;
  std::vector<bool> quiet_;
  std::vector<bool> freeze_;
  std::vector<bool> busy_;
  std::vector<int> baseline_at_;
};

}  // namespace kp
