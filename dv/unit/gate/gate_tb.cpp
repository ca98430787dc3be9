// kp_gate against a reference model written from the interface specification
#include <algorithm>
#include <array>
#include <cmath>
#include <map>

#include "../trig/kp_stuck_model.h"
#include "Vdut.h"
#include "kp_tb.h"

namespace {

constexpr int kTrigLag = TB_TRIG_LAG;
constexpr uint64_t kCycles = 2400000;
constexpr int kPhaseCycles = 20000;

// Unit timing, counted from the cycle in which cond_y carries the sample
constexpr int kFinalLag = kTrigLag + 67;
constexpr int kRiseLag = kTrigLag + 71;
constexpr int kCloseLag = kTrigLag + 71;
constexpr int kGateEndToClose = 5;

// With no gate and no peak window enabled, the event ends on its first sample
constexpr int kNoGateEnd = -64;

// Channel configuration words, as in the channel register map
constexpr int kCfgW = 512;
constexpr int kCfgPaddle = 1;
constexpr int kCfgTailSel = 8;
constexpr int kCfgGateTotal = 128;
constexpr int kCfgGateEnd = 16;
constexpr int kCfgGateEnable = 31;
constexpr int kCfgTotThr = 320;
constexpr int kCfgPuThr = 368;
constexpr int kCfgNoiseBits = 504;

// Slot buses
constexpr int kNumFeat = 8;
constexpr int kFeatW = 32;
constexpr int kSlotFeatW = kNumFeat * kFeatW;
constexpr int kMetaW = 71;
constexpr int kMetaTime = 0;
constexpr int kMetaFine = 48;
constexpr int kMetaReason = 54;
constexpr int kMetaTailSel = 66;
constexpr int kMetaLed = 70;

enum Feature { TOTAL, SHORT, TAIL1, TAIL2, TAIL3, PEAK, RISE, TOT };
enum Reason { STUCK = 0, GAP = 1, OVERRANGE = 2, DRIFT = 3, NONPOS = 4, NEG_TAIL = 5, PADDLE = 11 };
constexpr int kNumWindows = 6;
constexpr int kPeakWindow = 5;

constexpr int32_t kYMax = (1 << 20) - 1;
constexpr int32_t kYMin = -(1 << 20);
constexpr int kSampleBits = 14;
constexpr int kStuckBits = 13;
constexpr int kHoldWindow = 32;

struct Window {
  int start = 0;
  int end = -1;
  bool on = false;
  bool enabled() const { return on; }
};

struct Config {
  std::array<Window, kNumWindows> window;
  int tot_thr = 0;
  int pu_thr = 0;
  int noise_bits = 0;
  bool paddle = false;
  int tail_sel = 0;
  kp::Bits raw;
};

struct Sample {
  int32_t y = 0;
  int x = 0;  // raw 14-bit sample, signed
  bool gap = true;
  bool ovr = false;
};

struct Event {
  int64_t t = 0;
  int64_t trigger_at = 0;
  int slot = 0;
  Config cfg;
  uint64_t time = 0;
  unsigned fine = 0;
  unsigned flags = 0;
  bool led = false;
  int eclose = 0;
  int64_t close_at = 0;
  int64_t release_at = -1;
  std::array<int64_t, kNumFeat> final_at{};
  std::array<bool, kNumFeat> known{};
  std::array<uint32_t, kNumFeat> value{};
  bool reasons_known = false;
  unsigned reasons = 0;
};

// Traffic of one phase
enum class Stream { kPulses, kRandom, kQuiet };
enum class Gates { kShort, kLong, kEdges, kPeakLast };

struct Phase {
  Stream stream;
  Gates gates;
  unsigned trigger_percent;
  unsigned release_max;
  unsigned gap_per_mille;
  unsigned ovr_per_mille;
  unsigned holdoff_max;
  unsigned cfg_change_percent;
  bool resets;
  bool folded = false;
};

constexpr Phase kPhases[] = {
    {Stream::kPulses, Gates::kShort, 20, 40, 1, 1, 60, 30, false},
    {Stream::kPulses, Gates::kShort, 100, 400, 0, 0, 0, 50, false},
    {Stream::kPulses, Gates::kLong, 50, 100, 1, 2, 0, 50, false},
    {Stream::kRandom, Gates::kEdges, 100, 30, 2, 5, 0, 80, false},
    {Stream::kQuiet, Gates::kShort, 60, 20, 0, 0, 20, 50, false},
    {Stream::kPulses, Gates::kEdges, 100, 3, 3, 3, 0, 100, true},
    {Stream::kRandom, Gates::kShort, 100, 1500, 1, 1, 0, 20, false},
    {Stream::kPulses, Gates::kShort, 80, 60, 2, 2, 10, 50, true},
    {Stream::kPulses, Gates::kPeakLast, 100, 0, 0, 0, 0, 3, false},
    {Stream::kPulses, Gates::kShort, 100, 40, 0, 0, 0, 30, false, true},
};

constexpr uint64_t kNumPhases = sizeof kPhases / sizeof kPhases[0];

// Coverage goals the run must reach
enum Cover {
  kCoverEvents,
  kCoverStartPre,
  kCoverLongGate,
  kCoverDisabled,
  kCoverNoGates,
  kCoverLongPeak,
  kCoverPeakNonPositive,
  kCoverRise,
  kCoverGap,
  kCoverOvr,
  kCoverNonPos,
  kCoverNegTail,
  kCoverPaddle,
  kCoverStuck,
  kCoverSpanStuck,
  kCoverRiseStuck,
  kCoverHoldStuck,
  kCoverInsideStuck,
  kCoverDrift,
  kCoverClean,
  kCoverBackToBack,
  kCoverBothBusy,
  kCoverFirstAfterReset,
  kCoverResetBusy,
  kCoverPeakBehindRise,
  kCoverCount
};
constexpr const char* kCoverNames[kCoverCount] = {
    "events",         "gate from -64", "1,024-sample gate", "disabled gate",
    "no gate",        "peak window over 32", "peak not positive", "rise above 0",
    "GAP",            "OVERRANGE",     "NONPOS",            "NEG_TAIL",
    "PADDLE",         "STUCK",         "STUCK over the span", "STUCK by a step", "STUCK by a hold window", "STUCK inside the span alone", "DRIFT", "no reason",
    "back to back",   "both slots busy", "trigger after reset", "reset with a busy slot",
    "peak search behind a rise"};
constexpr int kCoverMin[kCoverCount] = {2000, 20, 5, 50, 5, 20, 20, 200, 20, 20, 20, 20,
                                        20,   20, 20, 20, 20, 20, 20, 200, 20, 50, 2,  2, 5};

class Reference {
 public:
  explicit Reference(kp::Bench<Vdut>& bench) : bench_(bench) {}

  void restart() { samples_.clear(); }
  int64_t next_index() const { return static_cast<int64_t>(samples_.size()); }
  void push(const Sample& sample) { samples_.push_back(sample); }

  // Indices before the first sample after reset were never taken
  Sample at(int64_t index) const {
    if (index < 0) return Sample{};
    if (index >= next_index()) {
      bench_.check(false, "reference needs sample %" PRId64 " before it exists", index);
      return Sample{};
    }
    return samples_[static_cast<size_t>(index)];
  }

  static int eclose(const Config& cfg) {
    int last = kNoGateEnd;
    bool any = false;
    for (const Window& window : cfg.window) {
      if (!window.enabled()) continue;
      last = any ? std::max(last, window.end) : window.end;
      any = true;
    }
    return last;
  }

  // Last sample of a feature, relative to the trigger, or false when it is disabled
  static bool last_sample(const Config& cfg, int feature, int* last) {
    const Window& window = feature == TOT                      ? cfg.window[0]
                           : (feature == PEAK || feature == RISE) ? cfg.window[kPeakWindow]
                                                                  : cfg.window[feature];
    *last = window.end;
    return window.enabled();
  }

  uint32_t feature(const Event& event, int feature) const {
    const Config& cfg = event.cfg;
    switch (feature) {
      case TOTAL:
      case SHORT:
      case TAIL1:
      case TAIL2:
      case TAIL3:
        return static_cast<uint32_t>(sum(event.t, cfg.window[feature]));
      case PEAK:
      case RISE: {
        int32_t peak = 0;
        int rise = 0;
        peak_and_rise(event.t, cfg.window[kPeakWindow], &peak, &rise);
        return static_cast<uint32_t>(feature == PEAK ? peak : rise);
      }
      default: {
        const Window& window = cfg.window[0];
        if (!window.enabled()) return 0;
        uint32_t count = 0;
        for (int i = window.start; i <= window.end; ++i) {
          if (at(event.t + i).y >= 64 * cfg.tot_thr) ++count;
        }
        return count;
      }
    }
  }

  unsigned reasons(const Event& event) const {
    const Config& cfg = event.cfg;
    unsigned bits = 0;
    if (event.flags & 1u) bits |= 1u << STUCK;
    if (event.flags & 2u) bits |= 1u << DRIFT;
    if (cfg.paddle) bits |= 1u << PADDLE;

    // Span over the five gates
    bool any = false;
    int first = 0;
    int last = 0;
    for (int gate = 0; gate < 5; ++gate) {
      const Window& window = cfg.window[gate];
      if (!window.enabled()) continue;
      first = any ? std::min(first, window.start) : window.start;
      last = any ? std::max(last, window.end) : window.end;
      any = true;
    }
    if (any) {
      for (int i = first; i <= last; ++i) {
        const Sample sample = at(event.t + i);
        if (sample.gap) bits |= 1u << GAP;
        if (!sample.gap && sample.ovr) bits |= 1u << OVERRANGE;
      }
      if (span_stuck(event.t, event.t + first, event.t + last, cfg.pu_thr)) bits |= 1u << STUCK;
      if (hold_stuck(event.t + first, event.t + last, cfg.noise_bits)) bits |= 1u << STUCK;
    }

    if (sum(event.t, cfg.window[TOTAL]) <= 0) bits |= 1u << NONPOS;
    for (int tail = TAIL1; tail <= TAIL3; ++tail) {
      if (cfg.window[tail].enabled() && sum(event.t, cfg.window[tail]) < 0) bits |= 1u << NEG_TAIL;
    }
    return bits;
  }

  // Stuck bits over the valid raw samples of a span, with the largest fall and
  // the largest rise from a sample more than half the pile-up threshold below
  // the baseline
  bool span_stuck(int64_t t, int64_t first, int64_t last, int pu_thr, bool* by_rise_only = nullptr,
                  bool with_inside = true) const {
    bool any = false;
    unsigned all_and = 0, all_or = 0;
    int low = 0, high = 0;
    int rise = 0;
    int fall = 0;
    for (int64_t j = first; j <= last; ++j) {
      const Sample sample = at(j);
      if (sample.gap) continue;
      const Sample before = at(j - 1);
      if (j > first && !before.gap && pu_thr != 0) {
        fall = std::max(fall, before.x - sample.x);
        if (before.y < -32 * pu_thr) rise = std::max(rise, sample.x - before.x);
      }
      const unsigned bits = static_cast<unsigned>(sample.x) & ((1u << kSampleBits) - 1u);
      all_and = any ? (all_and & bits) : bits;
      all_or = any ? (all_or | bits) : bits;
      low = any ? std::min(low, sample.x) : sample.x;
      high = any ? std::max(high, sample.x) : sample.x;
      any = true;
    }
    if (!any) return false;
    const unsigned moved = all_and ^ all_or;
    bool by_range = false;
    bool by_rise = false;
    for (int i = 0; i < kStuckBits; ++i) {
      if (moved & (1u << i)) continue;
      by_range = by_range || high - low > (2 << i) || (moved >> (i + 1)) != 0;
      by_rise = by_rise || 2 * rise > (1 << i) || 2 * fall > (1 << i);
    }
    if (by_rise_only != nullptr) *by_rise_only = by_rise && !by_range;
    return by_range || by_rise || (with_inside && inside_stuck(t, first, last, pu_thr));
  }

  // A bit that sticks or comes free inside the span, by the channel benches'
  // reference on a copy of the span
  bool inside_stuck(int64_t t, int64_t first, int64_t last, int pu_thr) const {
    std::vector<kp::Sample> span;
    for (int64_t j = first; j <= last; ++j) {
      const Sample sample = at(j);
      span.push_back(kp::Sample{sample.x, !sample.gap, sample.ovr});
    }
    auto y = [&](int64_t k) { return static_cast<int64_t>(at(first + k).y); };
    return kp::inside_stuck(span, y, t - first, 0, last - first, pu_thr, last - first + 1).stuck;
  }

  // A low bit kept over a window of 32 clean samples while a higher bit
  // changed, for a window that ends from the span's first sample to 31 after
  // its last
  bool hold_stuck(int64_t first, int64_t last, int noise_bits) const {
    for (int64_t end = first; end <= last + kHoldWindow - 1; ++end) {
      bool clean = true;
      for (int64_t j = end - kHoldWindow + 1; j <= end && clean; ++j) {
        const Sample sample = at(j);
        clean = j >= 0 && !sample.gap && !sample.ovr;
      }
      if (!clean) continue;
      for (int i = 0; i < noise_bits; ++i) {
        bool held = true;
        bool higher = false;
        for (int64_t j = end - kHoldWindow + 2; j <= end; ++j) {
          const unsigned now = static_cast<unsigned>(at(j).x) & ((1u << kSampleBits) - 1u);
          const unsigned before = static_cast<unsigned>(at(j - 1).x) & ((1u << kSampleBits) - 1u);
          held = held && ((now ^ before) >> i & 1u) == 0;
          higher = higher || (now >> (i + 1)) != (before >> (i + 1));
        }
        if (held && higher) return true;
      }
    }
    return false;
  }

  // Offsets of the first and last sample of the span, false when no gate is on
  static bool span_of(const Config& cfg, int* first, int* last) {
    bool any = false;
    for (int gate = 0; gate < 5; ++gate) {
      const Window& window = cfg.window[gate];
      if (!window.enabled()) continue;
      *first = any ? std::min(*first, window.start) : window.start;
      *last = any ? std::max(*last, window.end) : window.end;
      any = true;
    }
    return any;
  }

  // The event is STUCK by a hold window and by nothing else
  bool stuck_by_hold_only(const Event& event) const {
    int first = 0;
    int last = 0;
    const bool any = span_of(event.cfg, &first, &last);
    return any && (event.flags & 1u) == 0 && !span_stuck(event.t, event.t + first, event.t + last, event.cfg.pu_thr) &&
           hold_stuck(event.t + first, event.t + last, event.cfg.noise_bits);
  }

  // The event is STUCK by a rule for a bit that moved inside the span and by nothing else
  bool stuck_by_inside_only(const Event& event) const {
    int first = 0;
    int last = 0;
    const bool any = span_of(event.cfg, &first, &last);
    return any && (event.flags & 1u) == 0 &&
           !span_stuck(event.t, event.t + first, event.t + last, event.cfg.pu_thr, nullptr, false) &&
           !hold_stuck(event.t + first, event.t + last, event.cfg.noise_bits) &&
           inside_stuck(event.t, event.t + first, event.t + last, event.cfg.pu_thr);
  }

  // The event is STUCK by a step alone
  bool stuck_by_rise_only(const Event& event) const {
    int first = 0;
    int last = 0;
    const bool any = span_of(event.cfg, &first, &last);
    bool by_rise_only = false;
    return any && (event.flags & 1u) == 0 &&
           span_stuck(event.t, event.t + first, event.t + last, event.cfg.pu_thr, &by_rise_only) && by_rise_only;
  }

  void peak_and_rise(int64_t t, const Window& window, int32_t* peak, int* rise) const {
    *peak = 0;
    *rise = 0;
    if (!window.enabled()) return;
    const int first = std::max(window.start, window.end - 31);
    int32_t top = at(t + first).y;
    int top_index = first;
    for (int i = first; i <= window.end; ++i) {
      const int32_t y = at(t + i).y;
      if (y > top) {
        top = y;
        top_index = i;
      }
    }
    if (top <= 0) return;
    const int64_t lo = (static_cast<int64_t>(top) * 26) / 256;
    const int64_t hi = (static_cast<int64_t>(top) * 230) / 256;
    // Offsets may be negative, so the search goes backwards from the peak
    int t10 = top_index;
    int t90 = top_index;
    for (int i = top_index; i >= first; --i) {
      const int32_t y = at(t + i).y;
      if (y >= lo) t10 = i;
      if (y >= hi) t90 = i;
    }
    *peak = top;
    *rise = t90 - t10;
  }

 private:
  int64_t sum(int64_t t, const Window& window) const {
    int64_t total = 0;
    if (!window.enabled()) return 0;
    for (int i = window.start; i <= window.end; ++i) total += at(t + i).y;
    if (total > INT32_MAX || total < INT32_MIN) bench_.check(false, "sum outside 32 bits");
    return total;
  }

  kp::Bench<Vdut>& bench_;
  std::vector<Sample> samples_;
};

// Sample source: two-exponential pulses with noise, random words, or quiet noise
class Source {
 public:
  explicit Source(kp::Bench<Vdut>& bench) : bench_(bench) {}

  void set(const Phase& phase) {
    phase_ = phase;
    if (phase_.folded) stick();
  }

  void add_pulse(int64_t start) {
    Pulse pulse;
    pulse.start = start;
    const uint64_t spread = phase_.folded ? 2u * (stuck_mask_ + 1u) : 9000u;
    pulse.amplitude = 50.0 + static_cast<double>(bench_.below(spread));
    pulse.rise = 0.5 + static_cast<double>(bench_.below(40)) / 10.0;
    pulse.decay = 8.0 + static_cast<double>(bench_.below(300));
    pulse.undershoot = bench_.chance(20) ? -0.05 * static_cast<double>(bench_.below(8)) : 0.0;
    pulses_.push_back(pulse);
  }

  Sample next(int64_t index) {
    Sample sample;
    if (gap_left_ > 0) {
      --gap_left_;
      sample.y = 0;
      sample.gap = true;
      return sample;
    }
    if (bench_.below(1000) < phase_.gap_per_mille) {
      gap_left_ = static_cast<int>(bench_.below(100));
      sample.gap = true;
      return sample;
    }
    sample.gap = false;
    double value = 0.0;
    switch (phase_.stream) {
      case Stream::kRandom:
        sample.y = static_cast<int32_t>(bench_.below(1u << 21)) + kYMin;
        break;
      case Stream::kQuiet:
        sample.y = static_cast<int32_t>(noise(4.0) * 64.0) + static_cast<int32_t>(bench_.below(64));
        break;
      default:
        if (bench_.chance(1) && bench_.chance(10)) add_pulse(index);
        if (bench_.chance(1) && bench_.chance(5)) offset_ = noise(40.0);
        value = offset_ + noise(3.0);
        for (const Pulse& pulse : pulses_) {
          const double dt = static_cast<double>(index - pulse.start);
          if (dt < 0) continue;
          value += pulse.amplitude * (std::exp(-dt / pulse.decay) - std::exp(-dt / pulse.rise));
          value += pulse.amplitude * pulse.undershoot * (1.0 - std::exp(-dt / 20.0)) *
                   std::exp(-dt / 400.0);
        }
        sample.y = static_cast<int32_t>(std::llround(value * 64.0));
        pulses_.erase(std::remove_if(pulses_.begin(), pulses_.end(),
                                     [index](const Pulse& pulse) {
                                       return index - pulse.start > 4000;
                                     }),
                      pulses_.end());
        break;
    }
    sample.y = std::min(kYMax, std::max(kYMin, sample.y));
    sample.ovr = bench_.below(1000) < phase_.ovr_per_mille || sample.y >= kYMax;
    sample.x = raw(sample.y);

    // The conditioned sample follows the folded raw one, as in the channel
    if (phase_.folded) sample.y = 64 * (sample.x - lane_base_) + static_cast<int32_t>(bench_.below(64));
    return sample;
  }

  void restart() {
    pulses_.clear();
    gap_left_ = 0;
    stuck_mask_ = 0;
    if (phase_.folded) stick();
  }

  // A bit of weight 64 to 2048 that stays stuck through the phase
  void stick() {
    stuck_mask_ = 1u << (6 + bench_.below(6));
    stuck_value_ = bench_.chance(50) ? 0x3fffu : 0u;
    lane_base_ = static_cast<int>(bench_.below(400)) - 200;
  }

  // A bit sticks now and then, and comes loose again
  int raw(int32_t y) {
    if (!phase_.folded && bench_.below(3000) == 0) {
      stuck_mask_ = stuck_mask_ != 0 ? 0u : 1u << bench_.below(kStuckBits);
      stuck_value_ = bench_.chance(50) ? 0x3fffu : 0u;
      lane_base_ = static_cast<int>(bench_.below(400)) - 200;
    }
    int x = (y >> 6) + lane_base_;
    x = std::min((1 << (kSampleBits - 1)) - 1, std::max(-(1 << (kSampleBits - 1)), x));
    unsigned bits = static_cast<unsigned>(x) & ((1u << kSampleBits) - 1u);
    bits = (bits & ~stuck_mask_) | (stuck_value_ & stuck_mask_);
    return (static_cast<int>(bits << (32 - kSampleBits))) >> (32 - kSampleBits);
  }

 private:
  struct Pulse {
    int64_t start;
    double amplitude;
    double rise;
    double decay;
    double undershoot;
  };

  double noise(double sigma) {
    double sum = 0.0;
    for (int i = 0; i < 4; ++i) sum += static_cast<double>(bench_.below(1u << 16)) / 65536.0 - 0.5;
    return sum * sigma * std::sqrt(3.0);
  }

  kp::Bench<Vdut>& bench_;
  Phase phase_ = kPhases[0];
  std::vector<Pulse> pulses_;
  double offset_ = 0.0;
  int gap_left_ = 0;
  unsigned stuck_mask_ = 0;
  unsigned stuck_value_ = 0;
  int lane_base_ = 0;
};

void put_field(kp::Bits& bits, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      bits[static_cast<size_t>(bit / 32)] |= mask;
    } else {
      bits[static_cast<size_t>(bit / 32)] &= ~mask;
    }
  }
}

uint64_t get_field(const kp::Bits& bits, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((bits[static_cast<size_t>(bit / 32)] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

// One busy slot against its event: meta, final bits, feature values and reasons
void check_slot(kp::Bench<Vdut>& bench, const Reference& reference, Event& event, int slot,
                int64_t index, unsigned finals, const kp::Bits& feat, const kp::Bits& meta) {
  // Meta latched at the trigger
  const int meta_lsb = slot * kMetaW;
  bench.check(get_field(meta, meta_lsb + kMetaTime, 48) == event.time, "slot %d time", slot);
  bench.check(get_field(meta, meta_lsb + kMetaFine, 6) == event.fine, "slot %d fine time", slot);
  const uint64_t tail_sel = static_cast<uint64_t>(event.cfg.tail_sel);
  bench.check(get_field(meta, meta_lsb + kMetaTailSel, 2) == tail_sel, "slot %d tail_sel", slot);
  bench.check(get_field(meta, meta_lsb + kMetaLed, 1) == (event.led ? 1u : 0u), "slot %d LED", slot);

  // Each final bit rises exactly when its feature is exact, and the value holds
  for (int feature = 0; feature < kNumFeat; ++feature) {
    const bool final_bit = (finals >> feature) & 1u;
    const bool expected_final = index >= event.final_at[feature];
    bench.check(final_bit == expected_final,
                "slot %d feature %d final %d, expected %d (t %" PRId64 ")", slot, feature,
                final_bit, expected_final, event.t);
    if (!final_bit) continue;
    if (!event.known[feature]) {
      int last = 0;
      if (Reference::last_sample(event.cfg, feature, &last) && event.t + last >= index) {
        bench.check(false, "slot %d feature %d final before its last sample", slot, feature);
        continue;
      }
      event.value[feature] = reference.feature(event, feature);
      event.known[feature] = true;
    }
    const uint32_t value =
        static_cast<uint32_t>(get_field(feat, slot * kSlotFeatW + feature * kFeatW, kFeatW));
    bench.check(value == event.value[feature],
                "slot %d feature %d value 0x%08x, expected 0x%08x (t %" PRId64 ")", slot, feature,
                value, event.value[feature], event.t);
  }

  // Reasons known at the trigger show from the start, and all of them from close
  const unsigned reasons = static_cast<unsigned>(get_field(meta, meta_lsb + kMetaReason, 12));
  if (index >= event.close_at && !event.reasons_known) {
    event.reasons = reference.reasons(event);
    event.reasons_known = true;
  }
  if (event.reasons_known) {
    bench.check(reasons == event.reasons,
                "slot %d reasons 0x%03x, expected 0x%03x (t %" PRId64 ")", slot, reasons,
                event.reasons, event.t);
  } else {
    // STUCK may also come from the span before close
    const unsigned known_bits = (1u << DRIFT) | (1u << PADDLE);
    const unsigned early = reasons & known_bits;
    unsigned latched = 0;
    if (event.flags & 2u) latched |= 1u << DRIFT;
    if (event.cfg.paddle) latched |= 1u << PADDLE;
    bench.check(early == latched, "slot %d trigger reasons 0x%03x, expected 0x%03x", slot, early,
                latched);
    if (event.flags & 1u) {
      bench.check(reasons & (1u << STUCK), "slot %d lost its STUCK flag of the trigger", slot);
    }
  }
}

// Coverage of one closed event
void count_cover(const Event& event, std::array<int, kCoverCount>* cover) {
  ++(*cover)[kCoverEvents];
  const Config& ecfg = event.cfg;
  bool any = false;
  for (int window = 0; window < kNumWindows; ++window) {
    const Window& w = ecfg.window[window];
    if (!w.enabled()) {
      ++(*cover)[kCoverDisabled];
      continue;
    }
    any = true;
    if (w.start == -64) ++(*cover)[kCoverStartPre];
    if (w.end - w.start + 1 >= 1024) ++(*cover)[kCoverLongGate];
    if (window == kPeakWindow && w.end - w.start + 1 > 32) ++(*cover)[kCoverLongPeak];
  }
  if (!any) ++(*cover)[kCoverNoGates];
  if (ecfg.window[kPeakWindow].enabled()) {
    if (event.value[PEAK] == 0) ++(*cover)[kCoverPeakNonPositive];
    if (event.value[RISE] > 0) ++(*cover)[kCoverRise];
  }
  const unsigned bits = event.reasons;
  if (bits & (1u << GAP)) ++(*cover)[kCoverGap];
  if (bits & (1u << OVERRANGE)) ++(*cover)[kCoverOvr];
  if (bits & (1u << NONPOS)) ++(*cover)[kCoverNonPos];
  if (bits & (1u << NEG_TAIL)) ++(*cover)[kCoverNegTail];
  if (bits & (1u << PADDLE)) ++(*cover)[kCoverPaddle];
  if (bits & (1u << STUCK)) ++(*cover)[kCoverStuck];
  if ((bits & (1u << STUCK)) && !(event.flags & 1u)) ++(*cover)[kCoverSpanStuck];
  if (bits & (1u << DRIFT)) ++(*cover)[kCoverDrift];
  if (bits == 0) ++(*cover)[kCoverClean];
}

int random_offset(kp::Bench<Vdut>& bench, int low, int high) {
  return low + static_cast<int>(bench.below(static_cast<uint64_t>(high - low + 1)));
}

Window random_window(kp::Bench<Vdut>& bench, Gates style, bool peak) {
  Window window;
  if (bench.chance(12)) {
    window.start = random_offset(bench, -64, 1023);
    window.end = random_offset(bench, -64, 1023);
    return window;
  }
  window.on = true;
  switch (style) {
    case Gates::kLong:
      window.start = bench.chance(30) ? -64 : random_offset(bench, -64, 200);
      window.end = bench.chance(30) ? 1023 : random_offset(bench, window.start, 1023);
      if (bench.chance(20)) {
        window.start = 0;
        window.end = 1023;
      }
      break;
    case Gates::kEdges:
      window.start = bench.chance(40) ? -64 : random_offset(bench, -64, 40);
      window.end = window.start + static_cast<int>(bench.below(peak ? 70 : 30));
      break;
    default:
      window.start = bench.chance(20) ? -64 : random_offset(bench, -64, 60);
      window.end = std::min(1023, window.start + static_cast<int>(bench.below(peak ? 60 : 250)));
      break;
  }
  return window;
}

Config random_config(kp::Bench<Vdut>& bench, Gates style) {
  Config cfg;
  cfg.raw = bench.random_bits(kCfgW);
  const bool none = bench.chance(4);
  for (int index = 0; index < kNumWindows; ++index) {
    cfg.window[index] = random_window(bench, style, index == kPeakWindow);
    if (none) cfg.window[index] = Window{5, 4, false};
  }

  // Peak window last and searched from -64, so that back-to-back events start
  // a search while the previous rise is still being worked out
  if ((style == Gates::kPeakLast || (style == Gates::kEdges && bench.chance(30))) && !none) {
    Window& peak = cfg.window[kPeakWindow];
    peak.start = -64;
    peak.end = -64 + static_cast<int>(bench.below(32));
    peak.on = true;
    for (int gate = 0; gate < kPeakWindow; ++gate) {
      Window& window = cfg.window[gate];
      if (!window.enabled()) continue;
      window.start = random_offset(bench, -64, peak.end);
      window.end = random_offset(bench, window.start, peak.end);
    }
  }
  cfg.tot_thr = bench.chance(50) ? static_cast<int>(bench.below(200))
                                 : static_cast<int>(bench.below(1u << 14));
  cfg.paddle = bench.chance(10);
  cfg.tail_sel = static_cast<int>(bench.below(4));
  put_field(cfg.raw, kCfgPaddle, 1, cfg.paddle);
  put_field(cfg.raw, kCfgTailSel, 2, static_cast<uint64_t>(cfg.tail_sel));
  put_field(cfg.raw, kCfgTotThr, 14, static_cast<uint64_t>(cfg.tot_thr));
  cfg.pu_thr = bench.chance(50) ? static_cast<int>(bench.below(64))
                                : static_cast<int>(bench.below(1u << 14));
  put_field(cfg.raw, kCfgPuThr, 14, static_cast<uint64_t>(cfg.pu_thr));
  cfg.noise_bits = static_cast<int>(get_field(cfg.raw, kCfgNoiseBits, 2));
  for (int index = 0; index < kNumWindows; ++index) {
    const int lsb = kCfgGateTotal + 32 * index;
    put_field(cfg.raw, lsb, 12, static_cast<uint64_t>(cfg.window[index].start) & 0xfffu);
    const uint64_t end = static_cast<uint64_t>(cfg.window[index].end) & 0xfffu;
    put_field(cfg.raw, lsb + kCfgGateEnd, 12, end);
    put_field(cfg.raw, lsb + kCfgGateEnable, 1, cfg.window[index].on);
  }
  return cfg;
}

}  // namespace

int main(int argc, char** argv) {
  kp::Bench<Vdut> bench(argc, argv, "gate", kCycles + 100);
  Vdut& dut = *bench.dut;
  // No bank has the fit on here
  dut.trig_fit = 0;
  Reference reference(bench);
  Source source(bench);

  Phase phase = kPhases[0];
  Config cfg = random_config(bench, phase.gates);
  std::array<Event*, 2> slots{nullptr, nullptr};
  std::map<int64_t, Event> events;
  bool pending = false;
  Event planned;
  int64_t event_end = -1000000;
  int64_t cfg_stable_from = -1000000;
  int reset_left = 4;
  bool after_reset = false;
  std::array<int, kCoverCount> cover{};
  int64_t index = 0;
  int64_t last_peak_end = -1000000;
  bool cfg_due = false;
  uint64_t phase_index = 0;

  for (uint64_t step = 0; step < kCycles; ++step) {
    if (step % kPhaseCycles == 0) {
      // Every phase gets its share, in an order set by the seed
      if (step == 0) phase_index = bench.below(kNumPhases);
      phase = kPhases[phase_index++ % kNumPhases];
      source.set(phase);
      cfg_due = true;
    }
    if (phase.resets && reset_left == 0 && bench.below(4000) == 0) {
      reset_left = 1 + static_cast<int>(bench.below(4));
    }

    // Reset: every slot and event is dropped and the sample index restarts
    if (reset_left > 0) {
      if (slots[0] != nullptr || slots[1] != nullptr) ++cover[kCoverResetBusy];
      --reset_left;
      dut.rst_n = 0;
      dut.trig_valid = bench.chance(50);
      dut.slot_release = static_cast<uint8_t>(bench.below(4));
      dut.cond_y = static_cast<uint32_t>(bench.below(1u << 21));
      dut.cond_x = static_cast<uint32_t>(bench.below(1u << kSampleBits));
      dut.cond_gap = bench.chance(50);
      dut.cond_ovr = bench.chance(50);
      bench.settle();
      bench.check(dut.slot_trigger == 0, "slot_trigger %u in reset", dut.slot_trigger);
      bench.tick();
      slots = {nullptr, nullptr};
      events.clear();
      pending = false;
      event_end = -1000000;
      last_peak_end = -1000000;
      cfg_stable_from = -1000000;
      reference.restart();
      source.restart();
      index = 0;
      after_reset = true;
      continue;
    }
    dut.rst_n = 1;

    // Configuration changes only between events
    if (!pending && index > event_end &&
        (cfg_due || (bench.chance(phase.cfg_change_percent) && bench.chance(10)))) {
      cfg = random_config(bench, phase.gates);
      if (phase.folded) {
        cfg.pu_thr = static_cast<int>(bench.below(32));
        put_field(cfg.raw, kCfgPuThr, 14, static_cast<uint64_t>(cfg.pu_thr));
      }
      cfg_stable_from = index;
      cfg_due = false;
    }

    // Plan a trigger on this sample, to be delivered TRIG_LAG cycles later
    const int busy_count = (slots[0] != nullptr) + (slots[1] != nullptr);
    const bool force_first = after_reset && bench.chance(60);
    if (!pending && !cfg_due && busy_count < 2 && index >= event_end && index > cfg_stable_from &&
        (bench.chance(phase.trigger_percent) || force_first)) {
      pending = true;
      planned = Event();
      planned.t = force_first ? -kTrigLag : index;
      planned.trigger_at = planned.t + kTrigLag;
      planned.cfg = cfg;
      planned.time = bench.random() & 0xffffffffffffull;
      planned.fine = static_cast<unsigned>(bench.below(64));
      planned.flags = bench.chance(20) ? static_cast<unsigned>(bench.below(4)) : 0u;
      planned.led = bench.chance(30);
      planned.eclose = Reference::eclose(cfg);
      if (index == event_end) ++cover[kCoverBackToBack];
      // A search that starts while the previous rise is still in its pipeline
      const Window& peak_window = cfg.window[kPeakWindow];
      if (peak_window.enabled()) {
        const int64_t search_start =
            planned.t + std::max(peak_window.start, peak_window.end - 31);
        if (search_start - last_peak_end <= 4) ++cover[kCoverPeakBehindRise];
        last_peak_end = planned.t + peak_window.end;
      }
      const int64_t holdoff = static_cast<int64_t>(bench.below(phase.holdoff_max + 1));
      event_end = std::max(planned.t + holdoff, planned.t + planned.eclose + 65);
      if (phase.stream == Stream::kPulses && bench.chance(80)) {
        source.add_pulse(planned.t + 1 + static_cast<int64_t>(bench.below(4)) - 2);
      }
    }
    after_reset = false;

    // Sample for this index
    const Sample sample = source.next(index);
    reference.push(sample);
    dut.cond_y = static_cast<uint32_t>(sample.y) & 0x1fffffu;
    dut.cond_x = static_cast<uint32_t>(sample.x) & ((1u << kSampleBits) - 1u);
    dut.cond_gap = sample.gap;
    dut.cond_ovr = sample.ovr && !sample.gap;
    kp::put(dut.cfg, cfg.raw);

    // Trigger delivery
    Event* triggered = nullptr;
    dut.trig_valid = 0;
    dut.trig_led = bench.chance(50);
    if (pending && planned.trigger_at == index) {
      pending = false;
      const int slot = slots[0] == nullptr ? 0 : 1;
      bench.check(slots[slot] == nullptr, "testbench planned a trigger with no free slot");
      planned.slot = slot;
      planned.close_at = planned.t + planned.eclose + kCloseLag;
      for (int feature = 0; feature < kNumFeat; ++feature) {
        int last = 0;
        if (Reference::last_sample(planned.cfg, feature, &last)) {
          planned.final_at[feature] = planned.t + last + (feature == RISE ? kRiseLag : kFinalLag);
        } else {
          planned.final_at[feature] = planned.trigger_at + 1;
        }
      }
      triggered = &events[planned.trigger_at];
      *triggered = planned;
      dut.trig_valid = 1;
      kp::put(dut.trig_time, kp::Bits{static_cast<uint32_t>(planned.time),
                                       static_cast<uint32_t>(planned.time >> 32)});
      dut.trig_fine = planned.fine;
      dut.trig_flags = planned.flags;
      dut.trig_led = planned.led;
      if (planned.t < 0) ++cover[kCoverFirstAfterReset];
    }

    // Releases at random times after close
    uint8_t release = 0;
    for (int slot = 0; slot < 2; ++slot) {
      Event* event = slots[slot];
      if (event != nullptr && event->release_at == index) {
        release |= static_cast<uint8_t>(1u << slot);
      }
    }
    dut.slot_release = release;
    dut.pu_reason = 0;
    dut.sub_valid = 0;
    dut.sub_y = 0;
    bench.settle();

    // Slot handshakes
    const unsigned expected_busy = (slots[0] != nullptr) | ((slots[1] != nullptr) << 1);
    bench.check(dut.slot_busy == expected_busy, "slot_busy %u, expected %u", dut.slot_busy,
                expected_busy);
    bench.check(dut.slot_free == (expected_busy != 3), "slot_free %u with slots %u", dut.slot_free,
                expected_busy);
    const unsigned expected_trigger = triggered != nullptr ? 1u << triggered->slot : 0u;
    bench.check(dut.slot_trigger == expected_trigger, "slot_trigger %u, expected %u",
                dut.slot_trigger, expected_trigger);
    if (expected_busy == 3) ++cover[kCoverBothBusy];

    const kp::Bits feat = kp::get(dut.slot_feat, 2 * kSlotFeatW);
    const kp::Bits meta = kp::get(dut.slot_meta, 2 * kMetaW);
    unsigned expected_close = 0;
    unsigned expected_gate_end = 0;
    for (int slot = 0; slot < 2; ++slot) {
      Event* event = slots[slot];
      const unsigned finals = (dut.slot_final >> (slot * kNumFeat)) & 0xffu;
      if (event == nullptr) {
        bench.check(finals == 0, "free slot %d shows final bits 0x%02x", slot, finals);
        continue;
      }
      if (event->close_at == index) expected_close |= 1u << slot;
      if (event->close_at - kGateEndToClose == index) expected_gate_end |= 1u << slot;

      check_slot(bench, reference, *event, slot, index, finals, feat, meta);

      // Release after close, sometimes long after
      if (index == event->close_at) {
        event->release_at = index + 1 + static_cast<int64_t>(bench.below(phase.release_max + 1));
        count_cover(*event, &cover);
        if (reference.stuck_by_rise_only(*event)) ++cover[kCoverRiseStuck];
        if (reference.stuck_by_hold_only(*event)) ++cover[kCoverHoldStuck];
        if (reference.stuck_by_inside_only(*event)) ++cover[kCoverInsideStuck];
      }
    }
    bench.check(dut.slot_close == expected_close, "slot_close %u, expected %u", dut.slot_close,
                expected_close);
    bench.check(dut.slot_gate_end == expected_gate_end, "slot_gate_end %u, expected %u",
                dut.slot_gate_end, expected_gate_end);

    bench.tick();

    // Slot state after the edge
    for (int slot = 0; slot < 2; ++slot) {
      if (release & (1u << slot)) {
        events.erase(slots[slot]->trigger_at);
        slots[slot] = nullptr;
      }
    }
    if (triggered != nullptr) slots[triggered->slot] = triggered;
    ++index;
  }

  bool covered = true;
  for (int point = 0; point < kCoverCount; ++point) {
    std::printf("cover %-24s %d\n", kCoverNames[point], cover[point]);
    if (cover[point] < kCoverMin[point]) {
      std::printf("ERROR coverage goal missed: %s %d of %d\n", kCoverNames[point], cover[point],
                  kCoverMin[point]);
      covered = false;
    }
  }
  bench.check(covered, "coverage goals missed");
  return bench.finish();
}
