// Reference of waveform capture, from the Waveform capture, Trace format and
// Waveform capture registers sections of the interface specification
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "../../../include/kp_regs.h"

namespace wave {

constexpr int kChannels = 16;
constexpr int kSlots = 32;
constexpr int kEngines = 2;
constexpr int kDecideLag = 12;
constexpr int kCaptureEndLag = 131;
constexpr uint32_t kShapeReset = 0x00100100u;

// The unit samples a slot trigger for trigger sample t at edge t + 11
constexpr int kTriggerLag = kDecideLag - 1;

struct Trace {
  uint32_t sequence = 0;
  int channel = 0;
  int slot = 0;
  uint64_t time = 0;
  int length = 0;
  int pre = 0;
  int64_t trigger = 0;
  int64_t end_edge = 0;
  std::vector<uint16_t> samples;

  // Beats of 128 bits as four words each, header first
  std::vector<std::array<uint32_t, 4>> beats() const {
    const int sample_beats = 2 * ((length + 15) / 16);
    std::vector<std::array<uint32_t, 4>> out(2 + sample_beats, {0, 0, 0, 0});
    out[0][0] = static_cast<uint32_t>(time);
    out[0][1] = static_cast<uint32_t>((time >> 32) & 0xFFFFu) | (static_cast<uint32_t>(channel) << 16);
    out[0][2] = static_cast<uint32_t>(length) | (static_cast<uint32_t>(pre) << 16);
    out[0][3] = sequence;
    for (int k = 0; k < length; ++k) {
      const int beat = 2 + k / 8;
      const int lane = k % 8;
      out[beat][lane / 2] |= static_cast<uint32_t>(samples[k]) << (16 * (lane % 2));
    }
    return out;
  }
};

struct Candidate {
  int channel;
  int slot;
  int64_t trigger;
};

// Inputs of one edge at which rst_n is high
struct Edge {
  std::array<uint16_t, kChannels> sample{};
  uint32_t slot_trigger = 0;
  std::array<uint64_t, kSlots> slot_time{};
  uint16_t cfg_take = 0;
  uint16_t cfg_capture = 0;
  bool reg_write = false;
  uint32_t reg_addr = 0;
  uint32_t reg_wdata = 0;
  bool last_beat_taken = false;
};

class Model {
 public:
  Model() { reset(); }

  void reset() {
    edge_ = 0;
    history_.assign(kChannels, {});
    selected_ = 0;
    prescale_.fill(0);
    count_.fill(0);
    shape_ = kShapeReset;
    sequence_ = 0;
    taken_ = skipped_ = 0;
    taken_before_ = skipped_before_ = 0;
    busy_ = 0;
    candidates_.clear();
    pending_.clear();
    decided_.assign(kSlots, -1);
  }

  static bool shape_refused(uint32_t word) {
    const uint32_t length = word & 0x7FFu;
    const uint32_t pre = (word >> 16) & 0x7Fu;
    return length == 0 || length > KP_WAVE_MAX_LENGTH || pre > KP_WAVE_MAX_PRE || pre >= length;
  }

  static bool page(uint32_t addr) { return addr >= KP_WAVE_BASE && addr <= KP_WAVE_PAGE_END; }

  // Outcome of an access completing at the next edge
  bool refused(bool write, uint32_t addr, uint32_t wdata) const {
    if (!page(addr)) return true;
    return write && addr == KP_WAVE_SHAPE && shape_refused(wdata);
  }

  uint32_t read(uint32_t addr) const {
    if (!page(addr)) return 0;
    if (addr >= KP_WAVE_PRESCALE(0) && addr <= KP_WAVE_PRESCALE(15)) {
      return prescale_[(addr - KP_WAVE_PRESCALE(0)) / 4];
    }
    switch (addr) {
      case KP_WAVE_SHAPE: return shape_ & 0x007F07FFu;
      case KP_WAVE_SEQUENCE: return sequence_ & 0xFFFFu;
      case KP_WAVE_TAKEN: return saturate(taken_before_);
      case KP_WAVE_SKIPPED: return saturate(skipped_before_);
      default: return 0;
    }
  }

  // Engines busy as WAVE_STATUS shows them, counted
  int busy() const { return busy_; }

  void step(const Edge& in) {
    const int64_t e = edge_;

    // Counters are seen two edges after their decision
    taken_before_ = taken_;
    skipped_before_ = skipped_;

    for (int c = 0; c < kChannels; ++c) history_[c].push_back(in.sample[c]);

    // Decision for the candidates of the previous edge
    int free = kEngines - busy_;
    for (const auto& cand : candidates_) {
      if (free > 0) {
        --free;
        ++busy_;
        ++taken_;
        Trace trace;
        trace.sequence = sequence_ & 0xFFFFu;
        sequence_ = (sequence_ + 1) & 0xFFFFu;
        trace.channel = cand.channel;
        trace.slot = cand.slot;
        trace.time = in.slot_time[cand.slot] & 0xFFFFFFFFFFFFull;
        trace.length = static_cast<int>(shape_ & 0x7FFu);
        trace.pre = static_cast<int>((shape_ >> 16) & 0x7Fu);
        trace.trigger = cand.trigger;
        trace.end_edge = cand.trigger - trace.pre + trace.length + kCaptureEndLag;
        pending_.push_back(trace);
        decided_[cand.slot] = 1;
      } else {
        ++skipped_;
        decided_[cand.slot] = 0;
      }
    }
    candidates_.clear();

    // Slot triggers of this edge: prescale, in channel order
    for (int c = 0; c < kChannels; ++c) {
      const uint32_t bits = (in.slot_trigger >> (2 * c)) & 3u;
      if (bits == 0) continue;
      const int slot = 2 * c + ((bits & 2u) ? 1 : 0);
      decided_[slot] = 0;
      if (!((selected_ >> c) & 1u)) continue;
      const bool hit = count_[c] == 0;
      const uint32_t next = count_[c] + 1;
      count_[c] = next >= prescale_[c] ? 0 : next;
      if (hit) candidates_.push_back({c, slot, e - kTriggerLag});
    }

    selected_ = (selected_ & ~in.cfg_take) | (in.cfg_capture & in.cfg_take);

    if (in.reg_write && !refused(true, in.reg_addr, in.reg_wdata)) {
      if (in.reg_addr == KP_WAVE_SHAPE) shape_ = in.reg_wdata & 0x007F07FFu;
      for (int c = 0; c < kChannels; ++c) {
        if (in.reg_addr == KP_WAVE_PRESCALE(c)) {
          prescale_[c] = in.reg_wdata & 0xFFFFu;
          count_[c] = 0;
        }
      }
    }

    if (in.last_beat_taken) --busy_;
    ++edge_;
  }

  // Captured bit of a slot decided at the last edge: -1 not decided yet
  int decided(int slot) const { return decided_[slot]; }
  void forget(int slot) { decided_[slot] = -1; }

  // The trace that goes next: the earliest capture end, then the lowest
  // sequence number. Samples are filled in from the history.
  bool next_trace(Trace& out) {
    if (pending_.empty()) return false;
    auto best = pending_.begin();
    for (auto it = pending_.begin(); it != pending_.end(); ++it) {
      if (it->end_edge < best->end_edge ||
          (it->end_edge == best->end_edge && before(it->sequence, best->sequence))) {
        best = it;
      }
    }
    out = *best;
    pending_.erase(best);
    out.samples.assign(out.length, 0);
    for (int k = 0; k < out.length; ++k) {
      const int64_t index = out.trigger - out.pre + k;
      const auto& lane = history_[out.channel];
      if (index >= 0 && index < static_cast<int64_t>(lane.size())) out.samples[k] = lane[index];
    }
    return true;
  }

  int64_t edge() const { return edge_; }
  size_t pending() const { return pending_.size(); }
  uint64_t taken() const { return taken_; }
  uint64_t skipped() const { return skipped_; }

 private:
  static uint32_t saturate(uint64_t value) {
    return value > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(value);
  }
  // Sequence order modulo 2^16, for numbers less than half the range apart
  static bool before(uint32_t a, uint32_t b) { return ((a - b) & 0xFFFFu) >= 0x8000u; }

  int64_t edge_ = 0;
  std::vector<std::vector<uint16_t>> history_;
  uint32_t selected_ = 0;
  std::array<uint32_t, kChannels> prescale_{};
  std::array<uint32_t, kChannels> count_{};
  uint32_t shape_ = kShapeReset;
  uint32_t sequence_ = 0;
  uint64_t taken_ = 0;
  uint64_t skipped_ = 0;
  uint64_t taken_before_ = 0;
  uint64_t skipped_before_ = 0;
  int busy_ = 0;
  std::vector<Candidate> candidates_;
  std::deque<Trace> pending_;
  std::vector<int> decided_;
};

}  // namespace wave
