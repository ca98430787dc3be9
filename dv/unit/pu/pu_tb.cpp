// kp_channel's pile-up inspector against the reference of its section. The
// trigger and conditioning models give y and the trigger samples; the slots
// are released as the reorder buffer would, once every result is in.
// +profile=windows|random|noise|recover|fit picks the stimulus. The recover
// profile turns pile-up recovery on and also checks RECOVERED, GAP, OVERRANGE
// and every feature against the reference of section Pile-up recovery. The
// fit profile puts fit windows in the forest's banks and swaps them around
// triggers, and checks the span, close and event end of section Template fit.
#include <algorithm>
#include <array>
#include <climits>
#include <functional>
#include <string>

#include "../fe/kp_lane_stimulus.h"
#include "../trig/kp_slot_meta.h"
#include "../trig/kp_stuck_model.h"
#include "../trig/kp_trig_model.h"
#include "../trig/kp_trig_tb.h"
#include "Vdut.h"
#include "kp_pu_model.h"
#include "kp_recover_ref.h"
#include "kp_tb.h"

namespace {

using kp::ChannelConfig;
using kp::Sample;

constexpr int kPileupWord = 11;
constexpr int kShiftWord = 14;
constexpr int kReasonPre = 6;
constexpr int kReasonIn = 7;
constexpr int kReasonGap = 1;
constexpr int kReasonOverrange = 2;
constexpr int kTotWord = 10;
constexpr int kFaultWord = 15;
constexpr uint32_t kNoiseBits = 3;
constexpr int kReasonStuck = 0;
constexpr int kRecoverWord = 16;
constexpr int kMarginWord = 17;
constexpr int kFit01Word = 18;
constexpr int kFit23Word = 19;
constexpr int kConfigWords = 20;
constexpr int kMetaRecovered = 68;
constexpr int kNumFeat = 12;
constexpr int kSlotFeatW = kNumFeat * 32;
constexpr int kTriggerToGateEnd = 66;
constexpr int kGateEndToClose = 5;
constexpr int kGateEndToShift = 17;
constexpr int kGateEndToField = 18;

struct Reference {
  int64_t t = 0;
  kp::PileupSettings settings;
  kp::PileupResult result;
  const kp::EdgeDetector* detector = nullptr;
  int bank = 0;
  int eclose = 0;
  int elast = 0;
  bool gap = false;
  bool overrange = false;
  bool stuck = false;
  bool recovered = false;

  std::function<int64_t(int64_t)> y;

  bool edge_at(int rel) const { return detector->edge(t + rel); }
  bool peak_at(int rel) const { return detector->peak(t + rel); }
  bool steep_at(int rel) const { return detector->steep(t + rel); }
  // y[n-4] - (r + T/2) for the edge n = t + rel, negative when it is steep
  int64_t lean_at(int rel) const {
    return y(t + rel - 4) - detector->level_before(t + rel) - int64_t{32} * settings.threshold;
  }
};

// A directed event: the arm index of its main pulse and the corner it must reach
// A corner without a trigger checks that its pulse found the channel inside the
// event before it
struct Corner {
  int64_t arm = 0;
  std::string label;
  std::function<bool(const Reference&)> reached;
  bool triggers = true;
};

// A fit setting written to a bank, or a swap to it when swap is set, from
// iteration at on
struct BankStep {
  int64_t at = 0;
  int bank = 0;
  bool swap = false;
  uint32_t setting = 0;
};

struct Plan {
  std::vector<Sample> samples;
  std::vector<std::pair<int64_t, ChannelConfig>> commits;  // iteration of the COMMIT, new set
  std::vector<Corner> corners;
  std::vector<BankStep> bank_steps;  // in iteration order
};

// Fit settings as the forest's banks hand them over: {FIT, FIT_LEN, FIT_START}
constexpr int kFitSetW = 21;
constexpr int kFitLenLsb = 12;
constexpr int kFitEnable = 20;
constexpr int kFitCloseLag = 24;
constexpr int kHistoryW = 10;

uint32_t fit_word(int start, int length) {
  return (static_cast<uint32_t>(start) & 0xfffu) | (static_cast<uint32_t>(length) & 0xffu) << kFitLenLsb |
         1u << kFitEnable;
}

// On a rectangular pulse the fine time is F - 1, so these fractions give the
// fit phases 0 to 3
constexpr unsigned kPhaseFraction[4] = {16, 24, 40, 56};

// Weight words of every bank, phase and entry, {w2, w1}, written through the
// channel's host port before the first event
constexpr int kWeightWords = 2 * 512;

uint32_t weight_word(int index) {
  uint32_t x = static_cast<uint32_t>(index) * 2654435761u + 0x9e3779b9u;
  x ^= x >> 15;
  x *= 2246822519u;
  x ^= x >> 13;
  return x;
}

int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (int64_t{1} << shift) - 1) >> shift);
}

int64_t clamp32(int64_t value) {
  return std::max<int64_t>(INT32_MIN, std::min<int64_t>(INT32_MAX, value));
}

// FIT_A, FIT_B, FIT_ENERGY and FIT_RESIDUAL of section Template fit over the
// stream y, for the window of s with the weights of bank and phase
template <typename Y>
std::array<int64_t, 4> fit_features(int64_t t, const kp::PileupSettings& s, int bank, int phase, Y y) {
  std::array<int64_t, 4> f{};
  if (!s.fit_on) return f;
  int64_t c1 = 0;
  int64_t c2 = 0;
  int64_t energy = 0;
  for (int i = 0; i <= s.fit_end - s.fit_start; ++i) {
    const uint32_t word = weight_word(bank * 512 + phase * 128 + i);
    const int64_t sample = y(t + s.fit_start + i);
    c1 += sample * static_cast<int16_t>(word & 0xffffu);
    c2 += sample * static_cast<int16_t>(word >> 16);
    energy += sample * sample;
  }
  int shift = 0;
  auto fits = [](int64_t value) { return value >= -(int64_t{1} << 25) && value < (int64_t{1} << 25); };
  while (!fits(floor_shift(c1, shift)) || !fits(floor_shift(c2, shift))) ++shift;
  const __int128 short1 = floor_shift(c1, shift);
  const __int128 short2 = floor_shift(c2, shift);
  const __int128 q = (short1 * short1 + short2 * short2) << (2 * shift);
  const __int128 residual = static_cast<__int128>(energy) - (q >> 30);
  f[0] = clamp32(floor_shift(c1, 8));
  f[1] = clamp32(floor_shift(c2, 8));
  f[2] = std::min<int64_t>(INT32_MAX, energy >> 16);
  const __int128 scaled = residual >= 0 ? residual >> 16 : -((-residual + 65535) >> 16);
  f[3] = static_cast<int64_t>(std::max<__int128>(INT32_MIN, std::min<__int128>(INT32_MAX, scaled)));
  return f;
}

void set_fit(kp::PileupSettings& s, uint32_t word) {
  s.fit_on = ((word >> kFitEnable) & 1u) != 0;
  s.fit_start = static_cast<int>(kp::sign_extend(word & 0xfffu, 12));
  s.fit_end = s.fit_start + static_cast<int>((word >> kFitLenLsb) & 0xffu) - 1;
}

uint32_t pileup_word(unsigned pre, unsigned post, unsigned threshold) {
  return (pre & 0xffu) | (post & 0xffu) << 8 | (threshold & 0x3fffu) << 16;
}

kp::PileupSettings settings_of(const ChannelConfig& config) {
  kp::PileupSettings s;
  for (int g = 0; g < 5; ++g) {
    s.gate_enabled[g] = config.gate_end[g] >= config.gate_start[g];
    s.gate_start[g] = config.gate_start[g];
    s.gate_end[g] = config.gate_end[g];
  }
  const uint32_t pileup = config.other[kPileupWord];
  s.pre_window = pileup & 0xffu;
  s.post_window = (pileup >> 8) & 0xffu;
  s.threshold = (pileup >> 16) & 0x3fffu;
  s.shift_limit = config.other[kShiftWord] & 0xffffu;
  return s;
}

// Recovery settings in their register words
void set_recovery(ChannelConfig& config, const recover::Settings& r) {
  config.other.resize(kConfigWords, 0);
  config.other[kRecoverWord] = (r.enable ? 1u : 0u) | static_cast<uint32_t>(r.cut_back & 0xf) << 4 |
                               static_cast<uint32_t>(r.fit_log2 & 0x7) << 8 |
                               static_cast<uint32_t>(r.min & 0x3ff) << 16;
  config.other[kMarginWord] = static_cast<uint32_t>(r.margin) & 0x3fffu;
  config.other[kFit01Word] = r.f[0] | r.f[1] << 16;
  config.other[kFit23Word] = r.f[2] | r.r3 << 16;
}

recover::Settings recovery_of_config(const ChannelConfig& config) {
  recover::Settings r;
  if (config.other.size() < static_cast<size_t>(kConfigWords)) return r;
  const uint32_t word = config.other[kRecoverWord];
  r.enable = (word & 1u) != 0;
  r.cut_back = static_cast<int>((word >> 4) & 0xfu);
  r.fit_log2 = static_cast<int>((word >> 8) & 0x7u);
  r.min = static_cast<int>((word >> 16) & 0x3ffu);
  r.margin = static_cast<int>(config.other[kMarginWord] & 0x3fffu);
  r.f[0] = config.other[kFit01Word] & 0xffffu;
  r.f[1] = config.other[kFit01Word] >> 16;
  r.f[2] = config.other[kFit23Word] & 0xffffu;
  r.r3 = config.other[kFit23Word] >> 16;
  return r;
}

// Directed stimulus

// Rectangular pulses on a flat zero level. The main pulse arms at its first
// sample and, with fraction 16 and delay 4, triggers three samples later.
class Canvas {
 public:
  explicit Canvas(int64_t length) : samples_(static_cast<size_t>(length)) {
    for (Sample& s : samples_) s.valid = true;
  }

  void block(int64_t first, int length, int level) {
    for (int64_t n = first; n < first + length; ++n) at(n).x += level;
  }
  void gap(int64_t n) { at(n).valid = false; }
  void overrange(int64_t n) { at(n).overrange = true; }
  std::vector<Sample> take() { return std::move(samples_); }

 private:
  Sample& at(int64_t n) { return samples_[static_cast<size_t>(n)]; }
  std::vector<Sample> samples_;
};

constexpr int kMain = 1000;
constexpr int kMainLength = 10;
constexpr int kSmall = 200;  // below the arm threshold, above the pile-up threshold
constexpr int kTriggerAfterArm = 3;

// Fraction 16 and delay 4, with the five gates and the peak window given
ChannelConfig fixed_config(unsigned arm_thr, unsigned holdoff, const int (&starts)[6], const int (&ends)[6]) {
  ChannelConfig c = kp::reset_config();
  c.enable = true;
  c.arm_thr = arm_thr;
  c.cfd_fraction = 16;
  c.cfd_delay_field = 3;
  c.holdoff = holdoff;
  for (int w = 0; w < 6; ++w) {
    c.gate_start[w] = starts[w];
    c.gate_end[w] = ends[w];
  }
  return c;
}

ChannelConfig directed_config() {
  ChannelConfig c = fixed_config(300, 50, {-8, -8, 13, 1, 1, -4}, {99, 12, 99, 0, 0, 20});
  c.bl_log2 = 10;
  c.arm_timeout = 20;
  c.other[kPileupWord] = pileup_word(32, 40, 100);
  c.other[kShiftWord] = 640;
  return c;
}

Plan windows_plan() {
  Plan plan;
  struct Case {
    std::string label;
    std::function<void(Canvas&, int64_t t)> draw;
    std::function<bool(const Reference&)> reached;
  };
  struct Phase {
    ChannelConfig config;
    int spacing;
    std::vector<Case> cases;
    bool odd_baseline = false;
  };
  std::vector<Phase> phases;
  auto flags = [](bool pre, bool in, bool post) {
    return [=](const Reference& r) {
      return r.result.pu_pre == pre && r.result.pu_in == in && r.result.pu_post == post;
    };
  };
  auto small_at = [](int rel, int length) {
    return [=](Canvas& canvas, int64_t t) { canvas.block(t + rel, length, kSmall); };
  };

  // Base settings: span -8..99, pre-gate window -40..-9, post-gate window 100..139
  Phase base{directed_config(), 600, {}};
  base.cases.push_back({"clean", [](Canvas&, int64_t) {},
                        [](const Reference& r) { return !r.result.abstain && r.result.field == 0; }});
  base.cases.push_back({"pre -41 outside", small_at(-41, 3),
                        [=](const Reference& r) { return r.edge_at(-41) && flags(false, false, false)(r); }});
  base.cases.push_back({"pre -40 first", small_at(-40, 3),
                        [=](const Reference& r) { return r.edge_at(-40) && flags(true, false, false)(r); }});
  base.cases.push_back({"pre -12, peak -9 before the span", small_at(-12, 3),
                        [=](const Reference& r) { return r.peak_at(-9) && flags(true, false, false)(r); }});
  base.cases.push_back({"pre -11, peak -8 first in span", small_at(-11, 3),
                        [=](const Reference& r) { return r.peak_at(-8) && flags(true, true, false)(r); }});
  base.cases.push_back({"pre -9 last", small_at(-9, 1),
                        [=](const Reference& r) { return r.edge_at(-9) && r.result.pu_pre; }});
  base.cases.push_back({"in -8 first", small_at(-8, 2),
                        [=](const Reference& r) { return r.edge_at(-8) && flags(false, true, false)(r); }});
  base.cases.push_back({"in 8 after peak", small_at(8, 3),
                        [=](const Reference& r) { return r.edge_at(8) && flags(false, true, false)(r); }});
  base.cases.push_back({"in 99 last", small_at(99, 1),
                        [=](const Reference& r) { return r.edge_at(99) && r.result.pu_in; }});
  for (int rel = 95; rel <= 120; ++rel) {
    base.cases.push_back({"follow " + std::to_string(rel), small_at(rel, 3), [=](const Reference& r) {
                            const bool in_guard = rel >= 100 && rel <= 117;
                            return r.edge_at(rel) && r.result.abstain == in_guard;
                          }});
  }

  // Steep and slow edges after the last gate. T/2 is 50 LSB here. Every level
  // drops back to 0 by t + 164, the end of the event, so that the baseline
  // stays 0 for the cases after it.
  for (int rel = 100; rel <= 117; ++rel) {
    base.cases.push_back({"ramp edge " + std::to_string(rel),
                          [=](Canvas& canvas, int64_t t) {
                            for (int j = 1; rel - 50 + j <= 150; ++j) {
                              canvas.block(t + rel - 50 + j, 1, std::min(2 * j, 120));
                            }
                          },
                          [=](const Reference& r) {
                            return r.edge_at(rel) && !r.steep_at(rel) && !r.result.abstain && r.result.shift &&
                                   r.result.field != -32768;
                          }});
  }
  for (int rel : {100, 108, 117, 118}) {
    base.cases.push_back({"just over T " + std::to_string(rel),
                          [=](Canvas& canvas, int64_t t) { canvas.block(t + rel, 2, 101); },
                          [=](const Reference& r) {
                            return r.edge_at(rel) && r.steep_at(rel) && r.result.abstain == (rel <= 117);
                          }});
  }
  for (int rel : {100, 117, 118, 0}) {
    base.cases.push_back({"on the tail " + std::to_string(rel),
                          [=](Canvas& canvas, int64_t t) {
                            for (int j = 0; j < 150; ++j) canvas.block(t + 7 + j, 1, 100 - j / 2);
                            if (rel != 0) canvas.block(t + rel, 3, 150);
                          },
                          [=](const Reference& r) {
                            const bool later = rel != 0;
                            return (!later || (r.edge_at(rel) && r.steep_at(rel))) &&
                                   r.result.abstain == (later && rel <= 117) &&
                                   r.result.shift == !r.result.abstain;
                          }});
  }
  for (int rel : {100, 117}) {
    base.cases.push_back({"lean 0 at " + std::to_string(rel),
                          [=](Canvas& canvas, int64_t t) {
                            canvas.block(t + rel - 4, 1, 50);
                            canvas.block(t + rel, 2, 101);
                          },
                          [=](const Reference& r) {
                            return r.edge_at(rel) && r.lean_at(rel) == 0 && !r.steep_at(rel) &&
                                   !r.result.abstain && r.result.field != -32768;
                          }});
  }
  base.cases.push_back({"post 139 last", small_at(139, 1),
                        [=](const Reference& r) { return r.edge_at(139) && flags(false, false, true)(r); }});
  base.cases.push_back({"post 140 outside", small_at(140, 1),
                        [=](const Reference& r) { return r.edge_at(140) && flags(false, false, false)(r); }});
  for (int level : {10, 11, -10, -11}) {
    base.cases.push_back({"level " + std::to_string(level),
                          [=](Canvas& canvas, int64_t t) { canvas.block(t + 100, 41, level); },
                          [=](const Reference& r) {
                            return !r.result.abstain && r.result.shift == (level == 11 || level == -11);
                          }});
  }
  base.cases.push_back({"undershoot recovery", [](Canvas& canvas, int64_t t) { canvas.block(t + 100, 21, -300); },
                        [](const Reference& r) { return !r.edge_at(121) && !r.result.pu_post && r.result.shift; }});
  for (int rel : {99, 100, 107, 115, 116, 117}) {
    base.cases.push_back({"gap " + std::to_string(rel),
                          [=](Canvas& canvas, int64_t t) {
                            canvas.block(t + 100, 30, 20);
                            canvas.gap(t + rel);
                          },
                          [=](const Reference& r) { return r.result.abstain == (rel >= 100 && rel <= 115); }});
  }
  phases.push_back(base);

  // A high threshold lets large levels through, and SHIFT_LIMIT 0 turns the reject off
  Phase saturate{directed_config(), 600, {}};
  saturate.config.other[kPileupWord] = pileup_word(32, 40, 2000);
  saturate.config.other[kShiftWord] = 0;
  for (int level : {511, 512, 600, -511, -512, -600}) {
    saturate.cases.push_back({"saturate " + std::to_string(level),
                              [=](Canvas& canvas, int64_t t) { canvas.block(t + 100, 20, level); },
                              [=](const Reference& r) {
                                const int clamped = level > 0 ? (level >= 512 ? 32767 : 64 * level)
                                                              : (level <= -512 ? -32767 : 64 * level);
                                return !r.result.abstain && !r.result.shift && r.result.field == clamped;
                              }});
  }
  phases.push_back(saturate);

  // Inspector off: the shift test abstains and nothing is found
  Phase off{directed_config(), 600, {}};
  off.config.other[kPileupWord] = pileup_word(32, 40, 0);
  off.cases.push_back({"off, pile-up in span", small_at(30, 3),
                       [=](const Reference& r) { return r.result.abstain && flags(false, false, false)(r); }});
  off.cases.push_back({"off, level", [](Canvas& canvas, int64_t t) { canvas.block(t + 100, 41, 30); },
                       [](const Reference& r) { return r.result.abstain && !r.result.shift; }});
  phases.push_back(off);

  // Widest windows: span -64..1023, pre-gate window -319..-65, post-gate window 1024..1278
  Phase wide{directed_config(), 2400, {}};
  wide.config.gate_start[0] = -64;
  wide.config.gate_end[0] = 1023;
  wide.config.other[kPileupWord] = pileup_word(255, 255, 100);
  for (int rel : {-320, -319, -65, -64}) {
    wide.cases.push_back({"wide pre " + std::to_string(rel), small_at(rel, 2), [=](const Reference& r) {
                            return r.edge_at(rel) && r.result.pu_pre == (rel >= -319 && rel <= -65);
                          }});
  }
  for (int rel : {1023, 1024, 1278, 1279}) {
    wide.cases.push_back({"wide post " + std::to_string(rel), small_at(rel, 1), [=](const Reference& r) {
                            return r.edge_at(rel) && r.result.pu_post == (rel >= 1024 && rel <= 1278) &&
                                   r.result.pu_in == (rel == 1023);
                          }});
  }
  phases.push_back(wide);

  // Peak window past the gates: the verdicts come before the gate end
  for (int peak_end : {70, 98}) {
    Phase late_peak{directed_config(), 600, {}};
    late_peak.config.gate_end[0] = 60;
    late_peak.config.gate_end[2] = 60;
    late_peak.config.gate_start[5] = -4;
    late_peak.config.gate_end[5] = peak_end;
    late_peak.cases.push_back({"peak window to " + std::to_string(peak_end), small_at(75, 2),
                               [=](const Reference& r) {
                                 return r.eclose == peak_end && r.result.span_last == 60 && r.result.abstain;
                               }});
    phases.push_back(late_peak);
  }

  // No enabled gate
  Phase none{directed_config(), 600, {}};
  for (int w = 0; w < 5; ++w) none.config.gate_end[w] = none.config.gate_start[w] - 1;
  none.cases.push_back({"no gate", small_at(30, 3), [](const Reference& r) {
                          return !r.result.has_span && r.result.field == -32768 && !r.result.pu_in;
                        }});
  phases.push_back(none);

  // Commit while the slot is open: the new threshold hides a pulse in the post-gate window
  Phase commit{directed_config(), 800, {}};
  commit.config.other[kPileupWord] = pileup_word(32, 200, 100);
  commit.cases.push_back({"commit in post-gate window", small_at(250, 3),
                          [](const Reference& r) { return !r.edge_at(250) && !r.result.pu_post; }});
  phases.push_back(commit);

  // A baseline of 1/64 LSB: with a 64-sample average, one sample of 1 LSB in
  // every 64 quiet ones gives B = 1, the flat level reads y = -1 and r stays
  // 0. Only then can y[n-4] stand exactly one below r + T/2.
  Phase fraction{directed_config(), 600, {}, true};
  fraction.config.bl_log2 = 6;
  for (int rel : {100, 117}) {
    for (int level : {50, 51}) {
      const int64_t lean = 64 * level - 1 - 3200;
      fraction.cases.push_back({"lean " + std::to_string(lean) + " at " + std::to_string(rel),
                                [=](Canvas& canvas, int64_t t) {
                                  canvas.block(t + rel - 4, 1, level);
                                  canvas.block(t + rel, 2, 101);
                                },
                                [=](const Reference& r) {
                                  return r.edge_at(rel) && r.lean_at(rel) == lean &&
                                         r.steep_at(rel) == (lean < 0) && r.result.abstain == (lean < 0);
                                }});
    }
  }
  phases.push_back(fraction);

  // Lay out the phases, with a commit before each
  int64_t length = 2000;
  for (const Phase& phase : phases) length += 1000 + static_cast<int64_t>(phase.cases.size()) * phase.spacing;
  Canvas canvas(length + 3000);
  int64_t at = 200;
  for (const Phase& phase : phases) {
    plan.commits.push_back({at, phase.config});
    if (phase.odd_baseline) {
      for (int64_t n = at + 64 - at % 64; n < at + 800; n += 64) canvas.block(n, 1, 1);
    }
    at += 800;
    for (const Case& c : phase.cases) {
      const int64_t arm = at + (phase.config.gate_start[0] < -300 ? 400 : 100);
      if (phase.odd_baseline) {
        for (int64_t n = at + 64 - at % 64; n < at + phase.spacing; n += 64) {
          if (n < arm || n > arm + 250) canvas.block(n, 1, 1);
        }
      }
      canvas.block(arm, kMainLength, kMain);
      c.draw(canvas, arm + kTriggerAfterArm);
      plan.corners.push_back({arm, c.label, c.reached});
      if (c.label == "commit in post-gate window") {
        ChannelConfig quiet = phase.config;
        quiet.other[kPileupWord] = pileup_word(32, 200, 2000);
        plan.commits.push_back({arm + 20, quiet});
      }
      at += phase.spacing;
    }
  }
  plan.samples = canvas.take();
  return plan;
}

// Fit windows of the forest's banks in the span, the close and the event's
// end. Each phase writes its settings to the bank that is not active, swaps to
// it and then writes the other bank, so that both banks agree until the swap
// cases. Those swap to the other bank at iteration t + 1 + delta, around the
// edge at which sample t + 1 is taken, and back long after the event. A step
// at cycle c lands at edge c, so the cycle before it still has the old value.
Plan fit_plan() {
  Plan plan;
  struct Case {
    std::string label;
    std::function<void(Canvas&, int64_t t)> draw;
    std::function<bool(const Reference&)> reached;
    int swap_delta = 0;
    bool swaps = false;
    int start_bank = 0;
    int second_arm = 0;  // a second main pulse, as an offset from t, or 0
    bool second_triggers = false;
  };
  struct Phase {
    ChannelConfig config;
    uint32_t setting[2];
    int spacing;
    std::vector<Case> cases;
  };
  std::vector<Phase> phases;
  auto small_at = [](int rel, int length) {
    return [=](Canvas& canvas, int64_t t) { canvas.block(t + rel, length, kSmall); };
  };
  auto flags = [](bool pre, bool in, bool post) {
    return [=](const Reference& r) {
      return r.result.pu_pre == pre && r.result.pu_in == in && r.result.pu_post == post;
    };
  };

  // Gates -8..99 and peak window -4..20 as in the windows profile, with a fit
  // window of 40..139 past them: the span ends at 139, the close offset is
  // 163 and the event ends at t + 228
  const uint32_t past = fit_word(40, 100);
  Phase late{directed_config(), {past, past}, 700, {}};
  late.config.cfd_fraction = kPhaseFraction[0];
  late.cases.push_back({"fit past the gates", [](Canvas&, int64_t) {}, [](const Reference& r) {
                          return r.result.span_first == -8 && r.result.span_last == 139 && r.eclose == 163 &&
                                 r.elast == 139 && !r.result.abstain && r.result.field == 0;
                        }});
  late.cases.push_back({"fit in 120", small_at(120, 3),
                        [=](const Reference& r) { return r.edge_at(120) && flags(false, true, false)(r); }});
  late.cases.push_back({"fit in 139 last", small_at(139, 1),
                        [=](const Reference& r) { return r.edge_at(139) && flags(false, true, false)(r); }});
  late.cases.push_back({"fit post 140 first", small_at(140, 1), [=](const Reference& r) {
                          return r.edge_at(140) && flags(false, false, true)(r) && r.result.abstain;
                        }});
  late.cases.push_back({"fit post 179 last", small_at(179, 1),
                        [=](const Reference& r) { return r.edge_at(179) && flags(false, false, true)(r); }});
  late.cases.push_back({"fit post 180 outside", small_at(180, 1),
                        [=](const Reference& r) { return r.edge_at(180) && flags(false, false, false)(r); }});
  for (int level : {10, 11}) {
    late.cases.push_back({"fit level " + std::to_string(level),
                          [=](Canvas& canvas, int64_t t) { canvas.block(t + 140, 41, level); },
                          [=](const Reference& r) { return !r.result.abstain && r.result.shift == (level == 11); }});
  }
  for (int rel : {130, 139, 140}) {
    late.cases.push_back({"fit gap " + std::to_string(rel), [=](Canvas& canvas, int64_t t) { canvas.gap(t + rel); },
                          [=](const Reference& r) {
                            return r.gap == (rel <= 139) && r.result.abstain == (rel > 139);
                          }});
  }
  // The flat level, the pulse top and a tail of multiples of 8 with bit 4
  // clear leave bits 0 to 2 and 4 at 0, so the span is STUCK unless a
  // staircase from 2047 LSB down in it moves them without a fall of half of
  // bit 11. Neither falls by more than the pile-up threshold and more than
  // half its height in one sample, because such a fall is STUCK wherever it
  // lies in the span. The staircase's last sample in the span at 136 changes
  // every bit from 6 to 9, so that no bit stays at one value from a change to
  // the end of the span over more than two of its blocks. The main pulse's
  // eighth sample is lowered by 64 LSB, more than half the pile-up threshold
  // and less than all of it, so that its flat top is no shelf and makes no
  // concave fall. At 96 the whole staircase lies in the span, and the bend
  // from its halving steps to its slower fall meets the kink in the fall, so
  // only the staircase at 136 frees every bit without a rule firing.
  for (int rel : {96, 136, 140}) {
    late.cases.push_back({"fit stuck, staircase at " + std::to_string(rel),
                          [=](Canvas& canvas, int64_t t) {
                            const int tail[] = {712, 520, 392, 264, 200, 136, 104, 72, 40, 8};
                            const int steps[] = {2047, 1024, 512, 451, 330, 240, 175, 128, 94, 68, 50,
                                                 36,   26,   19,  14,  10,  7,   5,   3,   2,  1};
                            int64_t at = t + kMainLength - kTriggerAfterArm;
                            for (int level : tail) canvas.block(at++, 1, level);
                            at = t + rel;
                            for (int level : steps) canvas.block(at++, 1, level);
                            canvas.block(t - kTriggerAfterArm + 7, 1, -64);
                          },
                          [=](const Reference& r) { return r.stuck == (rel != 136); }});
  }
  for (int rel : {100, 139, 140}) {
    late.cases.push_back({"fit overrange " + std::to_string(rel),
                          [=](Canvas& canvas, int64_t t) { canvas.overrange(t + rel); },
                          [=](const Reference& r) { return r.overrange == (rel <= 139); }});
  }
  // A second pulse that starts at e + 1 finds the channel not yet re-armed,
  // and one that starts at e + 2 arms it
  for (int second : {229, 230}) {
    Case c{"fit end, second pulse at " + std::to_string(second), [](Canvas&, int64_t) {},
           [](const Reference& r) { return r.eclose == 163; }};
    c.second_arm = second;
    c.second_triggers = second == 230;
    late.cases.push_back(c);
  }
  phases.push_back(late);

  // Fit window -30..40 before the gates: span -30..99, pre-gate window -62..-31,
  // and the gates keep the close at 99
  const uint32_t early = fit_word(-30, 71);
  Phase before{directed_config(), {early, early}, 600, {}};
  before.config.cfd_fraction = kPhaseFraction[1];
  before.cases.push_back({"fit before the gates", [](Canvas&, int64_t) {}, [](const Reference& r) {
                            return r.result.span_first == -30 && r.result.span_last == 99 && r.eclose == 99 &&
                                   r.elast == 99;
                          }});
  for (int rel : {-63, -62, -31}) {
    before.cases.push_back({"fit pre " + std::to_string(rel), small_at(rel, 1), [=](const Reference& r) {
                              return r.edge_at(rel) && r.result.pu_pre == (rel >= -62);
                            }});
  }
  before.cases.push_back({"fit in -20, main edge after its peak", small_at(-20, 3),
                          [=](const Reference& r) { return r.edge_at(-20) && flags(false, true, false)(r); }});
  before.cases.push_back({"fit gap -25", [](Canvas& canvas, int64_t t) { canvas.gap(t - 25); },
                          [](const Reference& r) { return r.gap; }});
  phases.push_back(before);

  // The fit window alone: no gate and no peak window, span 0..49, close 73
  const uint32_t alone = fit_word(0, 50);
  Phase only{directed_config(), {alone, alone}, 600, {}};
  only.config.cfd_fraction = kPhaseFraction[2];
  for (int w = 0; w < 6; ++w) only.config.gate_end[w] = only.config.gate_start[w] - 1;
  only.cases.push_back({"fit alone", [](Canvas&, int64_t) {}, [](const Reference& r) {
                          return r.result.has_span && r.result.span_first == 0 && r.result.span_last == 49 &&
                                 r.eclose == 73 && r.elast == 49 && !r.result.abstain;
                        }});
  // The main pulse's own edge comes before the span and is PU_PRE
  only.cases.push_back({"fit alone, in 30", small_at(30, 3),
                        [=](const Reference& r) { return r.edge_at(30) && flags(true, true, false)(r); }});
  phases.push_back(only);

  // Recovery with its cut in the window past the gates: a 50 LSB tail to the
  // window's end holds the level, and a pulse on it at 120 puts the cut at
  // 118, so the fit reads the substitute from there to 139
  Phase recovery{directed_config(), {past, past}, 700, {}};
  recovery.config.cfd_fraction = kPhaseFraction[1];
  recover::Settings settings;
  settings.enable = true;
  settings.cut_back = 2;
  settings.fit_log2 = 3;
  settings.min = 30;
  settings.margin = 60;
  settings.f[0] = 58563;
  settings.f[1] = 57117;
  settings.f[2] = 55707;
  settings.r3 = 60801;
  set_recovery(recovery.config, settings);
  recovery.cases.push_back({"fit recovered, cut at 118",
                            [](Canvas& canvas, int64_t t) {
                              canvas.block(t + 8, 132, 50);
                              canvas.block(t + 120, 3, kSmall);
                            },
                            [](const Reference& r) { return r.edge_at(120) && r.recovered; }});
  phases.push_back(recovery);

  // Swaps around the trigger between bank 0 with the window 40..139 and bank 1
  // with the fit off. Under bank 0 a small pulse at 120 is PU_IN and a second
  // main pulse at 170 falls inside the event; under bank 1 the event ends at
  // t + 164, the small pulse is PU_POST and the second pulse triggers.
  Phase swaps{directed_config(), {past, 0}, 800, {}};
  swaps.config.cfd_fraction = kPhaseFraction[3];
  for (int from = 0; from < 2; ++from) {
    for (int delta = -3; delta <= 3; ++delta) {
      // A swap at the trigger's own edge leaves it the old bank
      const int bank = delta < 0 ? 1 - from : from;
      const std::string label = "swap to bank " + std::to_string(1 - from) + " at edge t + 1 + " +
                                std::to_string(delta);
      Case c{label, small_at(120, 3), [=](const Reference& r) {
               return r.bank == bank && r.result.pu_in == (bank == 0) && r.eclose == (bank == 0 ? 163 : 99);
             }};
      c.swaps = true;
      c.swap_delta = delta;
      c.start_bank = from;
      c.second_arm = 170;
      c.second_triggers = bank == 1;
      swaps.cases.push_back(c);
    }
  }
  phases.push_back(swaps);

  // Lay out the phases, with a commit and the bank settings before each
  int64_t length = 2000;
  for (const Phase& phase : phases) length += 1000 + static_cast<int64_t>(phase.cases.size()) * phase.spacing;
  Canvas canvas(length + 3000);
  int64_t at = 200;
  int active = 0;
  for (const Phase& phase : phases) {
    plan.commits.push_back({at, phase.config});
    plan.bank_steps.push_back({at, 1 - active, false, phase.setting[1 - active]});
    plan.bank_steps.push_back({at + 4, 1 - active, true, 0});
    active = 1 - active;
    plan.bank_steps.push_back({at + 100, 1 - active, false, phase.setting[1 - active]});
    if (phase.setting[0] != phase.setting[1] && active != 0) {
      plan.bank_steps.push_back({at + 200, 0, true, 0});
      active = 0;
    }
    at += 800;
    for (const Case& c : phase.cases) {
      const int64_t arm = at + 100;
      const int64_t t = arm + kTriggerAfterArm;
      if (c.swaps && c.start_bank != active) {
        plan.bank_steps.push_back({arm - 200, c.start_bank, true, 0});
        active = c.start_bank;
      }
      canvas.block(arm, kMainLength, kMain);
      c.draw(canvas, t);
      plan.corners.push_back({arm, c.label, c.reached});
      if (c.second_arm != 0) {
        canvas.block(t + c.second_arm, kMainLength, kMain);
        Corner second{t + c.second_arm, c.label + ", second pulse", [](const Reference&) { return true; }};
        second.triggers = c.second_triggers;
        plan.corners.push_back(second);
      }
      if (c.swaps) {
        plan.bank_steps.push_back({t + 1 + c.swap_delta, 1 - active, true, 0});
        plan.bank_steps.push_back({t + 500, active, true, 0});
      }
      at += phase.spacing;
    }
  }
  std::stable_sort(plan.bank_steps.begin(), plan.bank_steps.end(),
                   [](const BankStep& a, const BankStep& b) { return a.at < b.at; });
  plan.samples = canvas.take();
  return plan;
}

// Random stimulus

ChannelConfig random_pileup_config(std::mt19937_64& rng) {
  auto pick = [&](uint64_t limit) { return static_cast<int>(rng() % limit); };
  ChannelConfig c = kp::random_config(rng);
  c.enable = true;
  c.arm_thr = 60 + static_cast<unsigned>(pick(150));
  c.arm_timeout = 200;
  c.holdoff = static_cast<unsigned>(pick(300));
  c.cfd_fraction = 8 + static_cast<unsigned>(pick(40));
  c.cfd_delay_field = static_cast<unsigned>(pick(8));
  for (int w = 0; w < 5; ++w) {
    if (w != 0 && pick(4) == 0) {
      c.gate_start[w] = 5;
      c.gate_end[w] = 4;
      continue;
    }
    c.gate_start[w] = pick(5) == 0 ? -64 : -20 + pick(40);
    c.gate_end[w] = pick(8) == 0 ? c.gate_start[w] + pick(4) : c.gate_start[w] + 20 + pick(300);
  }
  c.gate_start[5] = -4;
  c.gate_end[5] = pick(6) == 0 ? 150 + pick(200) : 8 + pick(30);
  const unsigned threshold = pick(10) == 0 ? 0 : 20 + static_cast<unsigned>(pick(300));
  c.other[kPileupWord] = pileup_word(static_cast<unsigned>(pick(3) == 0 ? 255 - pick(4) : pick(256)),
                                     static_cast<unsigned>(pick(3) == 0 ? pick(20) : pick(256)), threshold);
  c.other[kShiftWord] = pick(5) == 0 ? 0 : static_cast<uint32_t>(64 * (1 + pick(100)) + pick(64));
  return c;
}

Plan random_plan(std::mt19937_64& rng, int64_t length) {
  Plan plan;
  kp::StreamShape shape;
  shape.pulse_rate = 1.0 / 350;
  shape.amplitude_min = 100;
  shape.amplitude_max = 4000;
  shape.level = static_cast<double>(rng() % 600) - 300;
  shape.gap_rate = 1.0 / 6000;
  shape.gap_max = 6;
  shape.step_rate = 1.0 / 3000;
  shape.step_max = 40;
  kp::Stream stream(shape, rng());
  for (int64_t n = 0; n < length; ++n) plan.samples.push_back(stream.next());
  plan.commits.push_back({2, random_pileup_config(rng)});
  for (int64_t at = 3000; at < length - 2000; at += 2000 + static_cast<int64_t>(rng() % 6000)) {
    plan.commits.push_back({at, random_pileup_config(rng)});
  }
  return plan;
}

// Use-case pulses with 3 LSB noise and saturated muons, one at a time
Plan noise_plan(std::mt19937_64& rng, int64_t length, int& muons) {
  Plan plan;
  ChannelConfig c = fixed_config(40, 64, {-8, -8, 13, 30, 60, -4}, {199, 12, 199, 199, 199, 20});
  c.bl_log2 = 6;
  c.freeze_timeout = 256;
  c.arm_timeout = 32;
  c.other[10] = 40;
  c.other[kPileupWord] = pileup_word(32, 64, 40);
  c.other[kShiftWord] = 64 * 40;
  plan.commits.push_back({2, c});

  std::normal_distribution<double> noise(0.0, 3.0);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  struct Shot {
    double start;
    double amplitude;
    double slow_fraction;
    bool muon;
  };
  std::vector<Shot> shots;
  muons = 0;
  for (double at = 1500; at < static_cast<double>(length) - 1500; at += 600 + 300 * unit(rng)) {
    Shot shot{at, 300 + 2700 * unit(rng), unit(rng) < 0.4 ? 0.25 : 0.05, unit(rng) < 0.15};
    muons += shot.muon;
    shots.push_back(shot);
  }
  const double offset = 100;
  size_t first = 0;
  for (int64_t n = 0; n < length; ++n) {
    double value = offset + noise(rng);
    bool clipped = false;
    while (first < shots.size() && shots[first].start + 900 < static_cast<double>(n)) ++first;
    for (size_t i = first; i < shots.size() && shots[i].start <= static_cast<double>(n); ++i) {
      const Shot& s = shots[i];
      const double tau = static_cast<double>(n) - s.start;
      if (s.muon) {
        // Forty samples at full scale, then the clipped fall
        if (tau < 40) {
          clipped = true;
        } else {
          const double fall = tau - 40;
          value += (8191 - offset) * (0.7 * std::exp(-fall / 3) + 0.3 * std::exp(-fall / 40));
        }
      } else {
        value += s.amplitude * (1 - std::exp(-tau)) *
                 ((1 - s.slow_fraction) * std::exp(-tau / 3) + s.slow_fraction * std::exp(-tau / 40));
      }
    }
    Sample sample;
    long code = clipped ? 8191 : std::lround(value);
    sample.overrange = code >= 8191;
    if (code > 8191) code = 8191;
    sample.x = static_cast<int>(code);
    sample.valid = true;
    plan.samples.push_back(sample);
  }
  return plan;
}

// Use-case pulses with a second pulse, a baseline ramp, a gap or an
// over-range run in the tail, and recovery settings that change at commits
Plan recover_plan(std::mt19937_64& rng, int64_t length) {
  Plan plan;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  auto pick = [&](uint64_t limit) { return static_cast<int>(rng() % limit); };
  // The arm threshold stands above the pile-up threshold, so that small bumps
  // before a pulse give edges and peaks without arming
  ChannelConfig base = fixed_config(150, 64, {-8, -8, 13, 30, 60, -4}, {199, 12, 199, 199, 199, 20});
  base.bl_log2 = 6;
  base.freeze_timeout = 256;
  base.arm_timeout = 32;
  base.other[kTotWord] = 40;
  base.other[kPileupWord] = pileup_word(32, 64, 40);
  base.other[kShiftWord] = 64 * 40;
  base.other[kFaultWord] = kNoiseBits << 24;

  // The example of the specification first, then settings drawn per segment
  auto settings_for = [&](bool example) {
    recover::Settings r;
    r.enable = example || pick(8) != 0;
    r.cut_back = example ? 2 : pick(16);
    r.fit_log2 = example ? 3 : pick(5);
    r.min = example ? 30 : (pick(4) == 0 ? pick(200) : pick(40));
    r.margin = example ? 10 : (pick(4) == 0 ? pick(64) : 4 + pick(20));
    const double decay = example ? 40.0 : 20.0 + 40.0 * unit(rng);
    const double rate = std::exp(-1.0 / decay);
    const double h = ((1 << r.fit_log2) + 1) / 2.0;
    for (int j = 0; j < 3; ++j) {
      r.f[j] = static_cast<uint32_t>(std::min(65535.0, std::round(65536.0 * std::pow(rate, h + j))));
    }
    r.r3 = static_cast<uint32_t>(std::min(65535.0, std::round(65536.0 * std::pow(rate, 3))));
    return r;
  };
  ChannelConfig first = base;
  set_recovery(first, settings_for(true));
  plan.commits.push_back({2, first});
  for (int64_t at = 30000; at < length - 2000; at += 15000 + pick(10000)) {
    ChannelConfig next = base;
    recover::Settings recovery = settings_for(false);
    const int span_kind = pick(4);
    if (span_kind == 0) {
      // The span opens well before the trigger
      next.gate_start[0] = -64 + pick(50);
      next.gate_start[1] = next.gate_start[0];
    } else if (span_kind == 1) {
      // The span opens near the pulse's own peak
      next.gate_start[0] = -1 - pick(8);
      next.gate_start[1] = next.gate_start[0];
    } else if (span_kind == 2) {
      // The span opens after the trigger, so that early edges lie outside it
      next.gate_start[0] = 1 + pick(30);
      next.gate_start[1] = next.gate_start[0];
      next.gate_end[1] = next.gate_start[1] + 12;
      for (int w = 2; w < 5; ++w) next.gate_start[w] = std::max(next.gate_start[w], next.gate_start[0]);
      // A one-sample CFD delay puts the trigger before the pulse's own peak
      next.cfd_delay_field = 0;
      recovery.enable = true;
      recovery.min = pick(10);
    }
    set_recovery(next, recovery);
    if (pick(4) == 0) {
      // Longer gates and a late peak window
      next.gate_end[0] = 400 + pick(600);
      next.gate_end[2] = next.gate_end[0];
      next.gate_end[5] = 20 + pick(200);
    }
    plan.commits.push_back({at, next});
  }

  std::normal_distribution<double> noise(0.0, 3.0);
  struct Shot {
    double start;
    double amplitude;
    double slow_fraction;
    double second_at;  // after start, or negative
    double second_amplitude;
    double third_at;  // after start, or negative
  };
  std::vector<Shot> shots;
  std::vector<std::pair<int64_t, double>> ramps;  // start and slope in LSB a sample
  std::vector<std::pair<int64_t, int>> gaps;
  std::vector<std::pair<int64_t, int>> clips;
  std::vector<std::pair<int64_t, int>> bumps;
  std::vector<int> bump_levels;
  struct Stick {
    int64_t first;
    int64_t last;
    int bit;
    bool value;
  };
  std::vector<Stick> sticks;
  for (double at = 1500; at < static_cast<double>(length) - 2500; at += 700 + 500 * unit(rng)) {
    Shot shot{at, 300 + 2700 * unit(rng), unit(rng) < 0.4 ? 0.25 : 0.05, -1.0, 0.0, -1.0};
    size_t segment = 0;
    while (segment + 1 < plan.commits.size() && plan.commits[segment + 1].first < at - 100) ++segment;
    const int span_start = std::min(plan.commits[segment].second.gate_start[0],
                                    plan.commits[segment].second.gate_start[1]);
    if (unit(rng) < 0.4) {
      // A bump below the arm threshold just before the pulse. Most end near
      // the start of the span, where the trigger falls four to six samples
      // after the pulse starts.
      const int length_bump = 2 + pick(5);
      const int64_t near_start = static_cast<int64_t>(at) + span_start + 3 + pick(4) - length_bump;
      const int64_t anywhere = static_cast<int64_t>(at) - 4 - pick(40);
      bumps.push_back({unit(rng) < 0.6 ? near_start : anywhere, length_bump});
      bump_levels.push_back(50 + pick(90));
    }
    const double kind = unit(rng);
    if (kind < 0.6) {
      shot.second_at = unit(rng) < 0.2 ? 3 + 30 * unit(rng) : 13 + 187 * unit(rng);
      shot.second_amplitude = 300 + 2700 * unit(rng);
      if (span_start > 6 && unit(rng) < 0.5) {
        // A pulse between the trigger and a span that opens after it
        shot.second_at = 5 + (span_start - 5) * unit(rng);
      }
      if (unit(rng) < 0.3 || span_start > 6) shot.third_at = shot.second_at + 20 + 150 * unit(rng);
    } else if (kind < 0.7) {
      // A ramp of 0.5 LSB a sample from 10 samples after the pulse, and back
      ramps.push_back({static_cast<int64_t>(at) + 10, 0.5});
      ramps.push_back({static_cast<int64_t>(at) + 410, -0.5});
    }
    const int64_t second = static_cast<int64_t>(at + (shot.second_at < 0 ? 100 : shot.second_at));
    if (unit(rng) < 0.1) gaps.push_back({second - 12 + pick(20), 1 + pick(3)});
    if (shot.second_at >= 0 && unit(rng) < 0.1) {
      shot.second_amplitude = 9000;
      clips.push_back({second, 5 + pick(10)});
    }
    if (shot.second_at >= 0 && unit(rng) < 0.15) {
      // A converter bit that sticks around the cut
      const int64_t from = second - 40 + pick(45);
      sticks.push_back({from, from + 30 + pick(300), pick(9), (rng() & 1u) != 0});
    }
    shots.push_back(shot);
  }

  const double offset = 100;
  size_t first_shot = 0;
  size_t next_ramp = 0;
  double ramp = 0.0;
  double slope = 0.0;
  for (int64_t n = 0; n < length; ++n) {
    while (next_ramp < ramps.size() && ramps[next_ramp].first <= n) {
      slope += ramps[next_ramp].second;
      ++next_ramp;
    }
    ramp = std::max(0.0, ramp + slope);
    double value = offset + ramp + noise(rng);
    while (first_shot < shots.size() && shots[first_shot].start + 1500 < static_cast<double>(n)) ++first_shot;
    for (size_t i = first_shot; i < shots.size() && shots[i].start <= static_cast<double>(n); ++i) {
      const Shot& s = shots[i];
      auto pulse = [](double tau, double amplitude, double slow) {
        return amplitude * (1 - std::exp(-tau)) * ((1 - slow) * std::exp(-tau / 3) + slow * std::exp(-tau / 40));
      };
      value += pulse(static_cast<double>(n) - s.start, s.amplitude, s.slow_fraction);
      if (s.second_at >= 0 && static_cast<double>(n) >= s.start + s.second_at) {
        value += pulse(static_cast<double>(n) - s.start - s.second_at, s.second_amplitude, 0.05);
      }
      if (s.third_at >= 0 && static_cast<double>(n) >= s.start + s.third_at) {
        value += pulse(static_cast<double>(n) - s.start - s.third_at, 400, 0.05);
      }
    }
    for (size_t b = 0; b < bumps.size(); ++b) {
      if (n >= bumps[b].first && n < bumps[b].first + bumps[b].second) value += bump_levels[b];
    }
    Sample sample;
    long code = std::lround(value);
    sample.overrange = code >= 8191;
    for (const auto& clip : clips) {
      if (n >= clip.first && n < clip.first + clip.second) sample.overrange = true;
    }
    if (code > 8191) code = 8191;
    for (const Stick& stick : sticks) {
      if (n < stick.first || n > stick.last) continue;
      code = stick.value ? (code | (1L << stick.bit)) : (code & ~(1L << stick.bit));
    }
    sample.x = static_cast<int>(code);
    sample.valid = true;
    for (const auto& gap : gaps) {
      if (n >= gap.first && n < gap.first + gap.second) sample.valid = false;
    }
    plan.samples.push_back(sample);
  }
  return plan;
}

// One event as the channel reported it
struct Seen {
  int slot = 0;
  int64_t trigger = -1;
  int64_t gate_end = -1;
  int64_t close = -1;
  int64_t shift_at = -1;
  int64_t late_at = -1;
  unsigned reasons = 0;
  bool recovered = false;
  std::array<int64_t, 12> features{};
  bool shift_reject = false;
  bool pu_post = false;
  int field = 0;
};

}  // namespace

int main(int argc, char** argv) {
  std::string profile = "windows";
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+profile=", 0) == 0) profile = arg.substr(9);
  }
  const bool recovering = profile == "recover";
  const bool fitting = profile == "fit";
  const int64_t length = profile == "windows" || fitting ? 0
                         : profile == "random"           ? 200000
                         : recovering                    ? 360000
                                                         : 240000;
  const std::string name = "pu_" + profile;
  kp::Bench<Vdut> bench(argc, argv, name.c_str(), 500000);
  std::mt19937_64 rng(bench.random());
  Vdut& dut = *bench.dut;

  int muons = 0;
  Plan plan = profile == "windows" ? windows_plan()
              : profile == "random" ? random_plan(rng, length)
              : recovering          ? recover_plan(rng, length)
              : fitting             ? fit_plan()
                                    : noise_plan(rng, length, muons);
  if (profile != "windows" && profile != "random" && profile != "noise" && !recovering && !fitting) {
    bench.fatal("no profile %s", profile.c_str());
  }
  const int64_t cycles = static_cast<int64_t>(plan.samples.size());

  kp::clear_fit(dut);
  kp::clear_led(dut);
  dut.rst_n = 0;
  dut.cfg_pending = 0;
  dut.slot_release = 0;
  dut.status_clear = 0;
  for (int i = 0; i < 3; ++i) bench.tick();

  // Run, with the commit bookkeeping of the channel testbench
  struct Record {
    bool slot_free = false;
    bool pending = false;
    int64_t commit_edge = 0;
    size_t shadow = 0;
  };
  std::vector<Record> records(static_cast<size_t>(cycles) + 2);
  std::vector<ChannelConfig> shadows(1, kp::reset_config());
  std::vector<Seen> seen;
  int current[2] = {-1, -1};
  int64_t release_at[2] = {-100, -100};
  bool pending = false;
  int64_t commit_edge = 0;
  size_t next_commit = 0;
  uint32_t last_valid[2] = {0, 0};
  bool released_before[2] = {false, false};

  // The forest's banks as kp_tree hands them over: settings, the active bank
  // in each cycle, and the bank each open slot holds
  uint32_t fit_words[2] = {0, 0};
  int active = 0;
  uint32_t history = 0;
  size_t next_step = 0;
  std::vector<uint8_t> active_in(static_cast<size_t>(cycles) + 2, 0);
  std::vector<std::array<uint32_t, 2>> fit_in(static_cast<size_t>(cycles) + 2);
  int64_t last_active[2] = {0, -1000};
  int next_weight = 0;
  int slot_bank[2] = {-1, -1};

  dut.rst_n = 1;
  for (int64_t k = 0; k < cycles; ++k) {
    const int64_t cycle = k - 1;
    const Sample& sample = plan.samples[static_cast<size_t>(k)];
    dut.s_adc_data = static_cast<uint16_t>(sample.x & 0x3fff);
    dut.s_adc_valid = sample.valid;
    dut.s_adc_overrange = sample.overrange;

    const bool commit = next_commit < plan.commits.size() && plan.commits[next_commit].first == cycle;
    uint32_t release = 0;
    for (int slot = 0; slot < 2; ++slot) {
      if (release_at[slot] == cycle) release |= 1u << slot;
    }
    // A bank is written only while no slot holds it, and neither is it nor has
    // it been active within the 32 cycles that follow a swap
    while (next_step < plan.bank_steps.size() && plan.bank_steps[next_step].at <= cycle) {
      const BankStep& step = plan.bank_steps[next_step++];
      if (step.swap) {
        active = step.bank;
      } else {
        const bool held = step.bank == active || cycle - last_active[step.bank] <= 40 ||
                          slot_bank[0] == step.bank || slot_bank[1] == step.bank;
        bench.check(!held, "testbench writes the held bank %d in cycle %" PRId64, step.bank, cycle);
        fit_words[step.bank] = step.setting;
      }
    }
    last_active[active] = cycle;
    if (cycle >= 0) {
      active_in[static_cast<size_t>(cycle)] = static_cast<uint8_t>(active);
      fit_in[static_cast<size_t>(cycle)] = {fit_words[0], fit_words[1]};
    }
    dut.fit_setting = static_cast<uint64_t>(fit_words[1]) << kFitSetW | fit_words[0];
    dut.bank_history = history;
    const bool writing = fitting && next_weight < kWeightWords;
    dut.host_valid = writing;
    dut.host_write = writing;
    dut.host_bank = static_cast<uint8_t>(next_weight >> 9);
    dut.host_addr = static_cast<uint16_t>(next_weight & 511);
    dut.host_wdata = weight_word(next_weight);
    for (int slot = 0; slot < 2; ++slot) {
      if ((release >> slot) & 1u) slot_bank[slot] = -1;
    }

    kp::put(dut.cfg_shadow, shadows.back().pack());
    dut.cfg_pending = pending;
    dut.run = 1;
    dut.slot_release = release;
    dut.time_lagged = static_cast<uint64_t>(cycle + 1 - kp::kTimeLag) & kp::kTimeMask;
    bench.settle();
    if (writing && dut.host_ready) ++next_weight;
    const bool take = dut.cfg_take;
    if (cycle >= 0) {
      Record& record = records[static_cast<size_t>(cycle)];
      record.slot_free = (dut.slot_busy & 3u) != 3u;
      record.pending = pending;
      record.commit_edge = commit_edge;
      record.shadow = shadows.size() - 1;
    }

    const kp::Bits meta = kp::get(dut.slot_meta, 2 * kp::kMetaWidth);
    for (int slot = 0; slot < 2; ++slot) {
      const uint32_t bit = 1u << slot;
      if (dut.slot_trigger & bit) {
        slot_bank[slot] = static_cast<int>((history >> (kHistoryW - 1)) & 1u);
        current[slot] = static_cast<int>(seen.size());
        Seen event;
        event.slot = slot;
        event.trigger = k;
        seen.push_back(event);
        last_valid[slot] = 0;
        continue;
      }
      if (current[slot] < 0) continue;
      Seen& event = seen[static_cast<size_t>(current[slot])];
      if (dut.slot_gate_end & bit) event.gate_end = k;
      if (dut.slot_close & bit) {
        event.close = k;
        event.reasons = static_cast<unsigned>(kp::meta_field(meta, slot, kp::kMetaReason, 12));
        event.recovered = kp::meta_field(meta, slot, kMetaRecovered, 1) != 0;
        const kp::Bits feat = kp::get(dut.slot_feat, 2 * kSlotFeatW);
        for (int f = 0; f < kNumFeat; ++f) {
          uint32_t word = feat[static_cast<size_t>(slot * kNumFeat + f)];
          event.features[static_cast<size_t>(f)] = static_cast<int32_t>(word);
        }
      }
      const uint32_t valids = ((dut.shift_valid >> slot) & 1u) | ((dut.pu_valid >> slot) & 1u) << 1;
      const bool reject = (dut.shift_reject >> slot) & 1u;
      const bool post = (dut.pu_post >> slot) & 1u;
      const int field = static_cast<int16_t>((dut.pu_shift >> (16 * slot)) & 0xffffu);
      if ((valids & 1u) && !(last_valid[slot] & 1u)) {
        event.shift_at = k;
        event.shift_reject = reject;
      } else if (valids & 1u) {
        bench.check(reject == event.shift_reject, "slot %d: shift reject changed while held", slot);
      }
      const bool released = (release >> slot) & 1u;
      bench.check(!(last_valid[slot] & ~valids) || released_before[slot], "slot %d: a result fell before release",
                  slot);
      bench.check(!released_before[slot] || valids == 0, "slot %d: results held after release", slot);
      released_before[slot] = released;
      if ((valids & 2u) && !(last_valid[slot] & 2u)) {
        event.late_at = k;
        event.pu_post = post;
        event.field = field;
        bench.check(valids & 1u, "slot %d: late fields before the shift verdict", slot);
      } else if (valids & 2u) {
        bench.check(post == event.pu_post && field == event.field, "slot %d: late fields changed while held",
                    slot);
      }
      last_valid[slot] = valids;
      if (event.close >= 0 && valids == 3u && release_at[slot] < event.trigger) {
        release_at[slot] = cycle + 1 + static_cast<int64_t>(rng() % 6);
      }
    }

    const bool still_pending = pending && !take;
    if (commit && !still_pending) commit_edge = k;
    pending = still_pending || commit;
    if (commit) {
      shadows.push_back(plan.commits[next_commit].second);
      ++next_commit;
    }
    bench.tick();
    history = ((history << 1) | static_cast<uint32_t>(active)) & ((1u << kHistoryW) - 1u);
  }

  // Reference: conditioning, triggers and the set each trigger latched. The
  // trigger for sample t latches the bank active at the edge of sample t + 1,
  // which the cycle before that edge shows.
  auto bank_of = [&](int64_t t) { return t >= 0 ? static_cast<int>(active_in[static_cast<size_t>(t)]) : 0; };
  auto fit_setting_of = [&](int64_t t) {
    return t >= 0 ? fit_in[static_cast<size_t>(t)][static_cast<size_t>(bank_of(t))] : 0u;
  };
  kp::ChannelModel model(kp::reset_config());
  model.set_fit_close([&](int64_t t) {
    kp::PileupSettings fit;
    set_fit(fit, fit_setting_of(t));
    return fit.fit_on ? fit.fit_end + kFitCloseLag : -64;
  });
  const int64_t last_index = cycles - kp::kLiveLag - 1;
  std::vector<unsigned> threshold_of(static_cast<size_t>(last_index) + 1, 0);
  std::vector<ChannelConfig> trigger_sets;
  unsigned threshold_now = 0;
  std::vector<std::pair<int64_t, unsigned>> threshold_takes;
  for (int64_t n = 0; n <= last_index; ++n) {
    const Record& at_arm = records[static_cast<size_t>(n + kp::kArmLag)];
    kp::IndexInputs in;
    in.sample = plan.samples[static_cast<size_t>(n)];
    in.run = true;
    in.slot_free = at_arm.slot_free;
    in.pending = at_arm.pending;
    in.commit_edge = at_arm.commit_edge;
    in.shadow = shadows[at_arm.shadow];
    const size_t before = model.triggers().size();
    const kp::IndexOutputs out = model.step(n, in);
    if (out.take) threshold_takes.push_back({n, (model.config().other[kPileupWord] >> 16) & 0x3fffu});
    if (model.triggers().size() > before) trigger_sets.push_back(model.config());
  }

  // A set taken at index j reaches the detector at index j + 2
  kp::EdgeDetector detector;
  size_t next_take = 0;
  for (int64_t n = 0; n <= last_index; ++n) {
    while (next_take < threshold_takes.size() && threshold_takes[next_take].first <= n - 2) {
      threshold_now = threshold_takes[next_take].second;
      ++next_take;
    }
    threshold_of[static_cast<size_t>(n)] = threshold_now;
    detector.step(model.fe().y(n), plan.samples[static_cast<size_t>(n)].valid, threshold_now);
  }
  auto y_of = [&](int64_t n) { return model.fe().y(n); };
  auto valid_of = [&](int64_t n) { return n >= 0 && plan.samples[static_cast<size_t>(n)].valid; };

  // Compare every event whose windows lie inside the run
  int compared = 0;
  int counts[5] = {0, 0, 0, 0, 0};
  int recovered_count = 0;
  int refused_count = 0;
  int gap_count = 0;
  int overrange_count = 0;
  int edge_before_count = 0;
  int peak_before_count = 0;
  int edge_boundary_count = 0;
  int early_edge_count = 0;
  int slow_guard_count = 0;
  int stuck_count = 0;
  int stuck_recovered_count = 0;
  int peak_boundary_count = 0;
  int fit_events = 0;
  unsigned phases_seen = 0;
  std::vector<Reference> references;
  for (size_t i = 0; i < model.triggers().size() && i < seen.size(); ++i) {
    const kp::TriggerEvent& trigger = model.triggers()[i];
    const Seen& event = seen[i];
    Reference ref;
    ref.t = trigger.t;
    ref.settings = settings_of(trigger_sets[i]);
    ref.detector = &detector;
    ref.y = y_of;
    ref.bank = bank_of(trigger.t);
    set_fit(ref.settings, fit_setting_of(trigger.t));
    ref.eclose = trigger_sets[i].end_max();
    ref.elast = ref.eclose;
    if (ref.settings.fit_on) {
      ref.eclose = std::max(ref.eclose, ref.settings.fit_end + kFitCloseLag);
      ref.elast = std::max(ref.elast, ref.settings.fit_end);
    }
    ref.result = kp::judge_event(trigger.t, ref.settings, detector, y_of, valid_of);
    if (ref.result.has_span) {
      const int64_t end = trigger.t + ref.result.span_last;
      slow_guard_count += detector.any_edge(end + 1, end + 18) && !detector.any_steep(end + 1, end + 18);
    }
    if (ref.result.has_span && fitting) {
      const int64_t first = trigger.t + ref.result.span_first;
      const int64_t last = trigger.t + ref.result.span_last;
      for (int64_t k = first; k <= last; ++k) {
        ref.gap = ref.gap || !valid_of(k);
        ref.overrange = ref.overrange || (valid_of(k) && plan.samples[static_cast<size_t>(k)].overrange);
      }
      const ChannelConfig& set = trigger_sets[i];
      const int pu_thr = static_cast<int>((set.other[kPileupWord] >> 16) & 0x3fffu);
      const int noise_bits = static_cast<int>((set.other[kFaultWord] >> 24) & 3u);
      ref.stuck = kp::span_stuck(plan.samples, y_of, trigger.t, first, last, pu_thr, last + 1).stuck ||
                  kp::hold_stuck(plan.samples, first, last, noise_bits);
    }
    references.push_back(ref);
    const int reach = ref.result.span_last + static_cast<int>(std::max(18u, ref.settings.post_window + 1)) + 100;
    if (trigger.t + reach > last_index || event.late_at < 0) break;

    bench.check(event.trigger == trigger.t + kp::kTimeLag + 1, "event %zu: trigger of sample %" PRId64
                " at %" PRId64, i, trigger.t, event.trigger);
    kp::PileupResult want = ref.result;
    std::function<int64_t(int64_t)> event_stream = y_of;
    if (recovering || fitting) {
      const ChannelConfig& set = trigger_sets[i];
      auto sample = [&](int64_t k, int64_t& y, bool& valid) {
        y = y_of(k);
        valid = valid_of(k);
      };
      const kp::RecoveryRef rec = kp::recovery_of(trigger.t, ref.result, recovery_of_config(set), detector,
                                                  trigger.t + ref.eclose, sample);
      const bool recovered = rec.outcome.recovered;
      const int64_t cut = rec.outcome.cut;
      if (rec.has_edge && rec.n < trigger.t) ++edge_before_count;
      // The span's start against the peak of the last edge before t, and
      // against the last peak before t
      if (want.has_span && want.span_first < 0) {
        const int64_t start = trigger.t + want.span_first;
        int64_t edge = trigger.t - 1;
        while (edge > start - 200 && !detector.edge(edge)) --edge;
        int64_t peak = edge - 1;
        while (peak > start - 200 && !detector.peak(peak)) --peak;
        if (detector.edge(edge) && detector.peak(peak) && (peak == start || peak == start - 1)) {
          ++edge_boundary_count;
        }
        int64_t last_peak = trigger.t - 1;
        while (last_peak > start - 200 && !detector.peak(last_peak)) --last_peak;
        if (detector.peak(last_peak) && (last_peak == start || last_peak == start - 1)) ++peak_boundary_count;
      }
      // An edge after t but before the span, after a peak since t
      if (want.has_span && want.span_first > 0) {
        bool peak_seen = false;
        for (int64_t k = trigger.t; k < trigger.t + want.span_first; ++k) {
          if (peak_seen && detector.edge(k)) {
            ++early_edge_count;
            break;
          }
          peak_seen = peak_seen || detector.peak(k);
        }
      }
      if (recovered && rec.p < trigger.t) ++peak_before_count;
      if (recovered) {
        want.pu_in = false;
        want.abstain = true;
        want.shift = false;
        want.field = -32768;
        ++recovered_count;
      } else if (rec.has_edge) {
        ++refused_count;
      }
      bench.check(event.recovered == recovered, "event %zu (t %" PRId64 "): RECOVERED %d, expected %d (edge %d at %"
                  PRId64 ", level %" PRId64 ", m %" PRId64 ")", i, trigger.t, event.recovered, recovered,
                  rec.has_edge, rec.n, rec.outcome.level, rec.m);

      // GAP and OVERRANGE over the span, before the cut when recovered
      bool gap = false;
      bool overrange = false;
      if (want.has_span) {
        const int64_t last = recovered ? cut - 1 : trigger.t + want.span_last;
        for (int64_t k = trigger.t + want.span_first; k <= last; ++k) {
          const bool valid = valid_of(k);
          gap = gap || !valid;
          overrange = overrange || (valid && k >= 0 && plan.samples[static_cast<size_t>(k)].overrange);
        }
      }
      const bool seen_gap = (event.reasons >> kReasonGap) & 1u;
      const bool seen_overrange = (event.reasons >> kReasonOverrange) & 1u;
      bench.check(seen_gap == gap, "event %zu (t %" PRId64 "): GAP %d, expected %d", i, trigger.t, seen_gap, gap);

      // STUCK from the span alone, since the lane windows are off
      bool stuck = false;
      if (want.has_span) {
        const int64_t first = trigger.t + want.span_first;
        const int64_t last = trigger.t + want.span_last;
        const int pu_thr = static_cast<int>((set.other[kPileupWord] >> 16) & 0x3fffu);
        const int noise_bits = static_cast<int>((set.other[kFaultWord] >> 24) & 3u);
        stuck = kp::span_stuck(plan.samples, y_of, trigger.t, first, last, pu_thr, recovered ? cut : last + 1).stuck ||
                kp::hold_stuck(plan.samples, first, last, noise_bits);
      }
      const bool seen_stuck = (event.reasons >> kReasonStuck) & 1u;
      bench.check(seen_stuck == stuck, "event %zu (t %" PRId64 ", recovered %d): STUCK %d, expected %d", i,
                  trigger.t, recovered, seen_stuck, stuck);
      stuck_count += stuck;
      stuck_recovered_count += stuck && recovered;
      bench.check(seen_overrange == overrange, "event %zu (t %" PRId64 "): OVERRANGE %d, expected %d", i, trigger.t,
                  seen_overrange, overrange);
      gap_count += gap;
      overrange_count += overrange;

      // Features over y, or z from the cut on
      auto stream = [&](int64_t k) {
        if (recovered && k >= cut) return rec.outcome.z[static_cast<size_t>(k - cut)];
        return y_of(k);
      };
      event_stream = [=](int64_t k) {
        if (recovered && k >= cut) return rec.outcome.z[static_cast<size_t>(k - cut)];
        return y_of(k);
      };
      references.back().recovered = recovered;
      const std::array<int64_t, 8> features = kp::features_of(trigger.t, set, stream);
      for (int f = 0; f < 8; ++f) {
        bench.check(event.features[static_cast<size_t>(f)] == features[static_cast<size_t>(f)],
                    "event %zu (t %" PRId64 ", recovered %d): feature %d is %" PRId64 ", expected %" PRId64, i,
                    trigger.t, recovered, f, event.features[static_cast<size_t>(f)],
                    features[static_cast<size_t>(f)]);
      }
    }
    const bool pre = (event.reasons >> kReasonPre) & 1u;
    const bool in = (event.reasons >> kReasonIn) & 1u;
    bench.check(pre == want.pu_pre, "event %zu (t %" PRId64 "): PU_PRE %d, expected %d", i, trigger.t, pre,
                want.pu_pre);
    bench.check(in == want.pu_in, "event %zu (t %" PRId64 "): PU_IN %d, expected %d", i, trigger.t, in,
                want.pu_in);
    bench.check(event.pu_post == want.pu_post, "event %zu (t %" PRId64 "): PU_POST %d, expected %d", i,
                trigger.t, event.pu_post, want.pu_post);
    bench.check(event.shift_reject == want.shift, "event %zu (t %" PRId64 "): SHIFT %d, expected %d (mean %" PRId64
                ")", i, trigger.t, event.shift_reject, want.shift, want.mean);
    bench.check(event.field == want.field, "event %zu (t %" PRId64 "): SHIFT field %d, expected %d", i,
                trigger.t, event.field, want.field);

    // The close comes a fixed time after sample t + Eclose is integrated, and
    // the gate end integrates sample t + Elast
    bench.check(event.close - event.trigger == kTriggerToGateEnd + kGateEndToClose + ref.eclose,
                "event %zu (t %" PRId64 "): close %" PRId64 " cycles after the trigger, Eclose %d", i, trigger.t,
                event.close - event.trigger, ref.eclose);
    bench.check(event.gate_end - event.trigger == kTriggerToGateEnd + ref.elast,
                "event %zu (t %" PRId64 "): gate end %" PRId64 " cycles after the trigger, Elast %d", i,
                trigger.t, event.gate_end - event.trigger, ref.elast);

    // The fit's features with the bank and phase of the trigger, on the stream
    // the integrators read
    if (fitting) {
      const int phase = trigger.fine >> 4;
      const std::array<int64_t, 4> fit = fit_features(trigger.t, ref.settings, ref.bank, phase, event_stream);
      for (int f = 0; f < 4; ++f) {
        bench.check(event.features[static_cast<size_t>(8 + f)] == fit[static_cast<size_t>(f)],
                    "event %zu (t %" PRId64 ", bank %d, phase %d): fit feature %d is %" PRId64 ", expected %" PRId64,
                    i, trigger.t, ref.bank, phase, 8 + f, event.features[static_cast<size_t>(8 + f)],
                    fit[static_cast<size_t>(f)]);
      }
      fit_events += ref.settings.fit_on;
      phases_seen |= ref.settings.fit_on ? 1u << phase : 0u;
    }

    // Verdict times from the gate end
    if (want.has_span) {
      const int64_t skew = want.span_last - ref.elast;
      const int64_t late = std::max<int64_t>(kGateEndToField, ref.settings.post_window + 1);
      bench.check(event.shift_at - event.gate_end == kGateEndToShift + skew,
                  "event %zu: shift verdict %" PRId64 " cycles after the gate end, expected %" PRId64, i,
                  event.shift_at - event.gate_end, kGateEndToShift + skew);
      bench.check(event.late_at - event.gate_end == late + skew,
                  "event %zu: late fields %" PRId64 " cycles after the gate end, expected %" PRId64, i,
                  event.late_at - event.gate_end, late + skew);
    } else {
      bench.check(event.shift_at == event.trigger + 1, "event %zu: no span, shift verdict at %" PRId64, i,
                  event.shift_at);
    }
    ++compared;
    counts[0] += want.pu_pre;
    counts[1] += want.pu_in;
    counts[2] += want.pu_post;
    counts[3] += want.shift;
    counts[4] += want.abstain;
    if (bench.errors() > 20) bench.fatal("too many mismatches");
  }
  std::printf("events %d of %zu: PU_PRE %d, PU_IN %d, PU_POST %d, SHIFT %d, abstained %d\n", compared,
              model.triggers().size(), counts[0], counts[1], counts[2], counts[3], counts[4]);
  std::printf("only slow edges in the shift guard %d\n", slow_guard_count);

  // Each directed event reached its corner
  int triggering_corners = 0;
  for (const Corner& corner : plan.corners) {
    const Reference* found = nullptr;
    for (const Reference& ref : references) {
      if (ref.t == corner.arm + kTriggerAfterArm) found = &ref;
    }
    if (!corner.triggers) {
      bench.check(found == nullptr, "corner '%s': a trigger at %" PRId64 " inside the event before it",
                  corner.label.c_str(), corner.arm + kTriggerAfterArm);
      continue;
    }
    ++triggering_corners;
    bench.check(found != nullptr, "corner '%s': no trigger at %" PRId64, corner.label.c_str(),
                corner.arm + kTriggerAfterArm);
    if (found != nullptr) bench.check(corner.reached(*found), "corner '%s' not reached", corner.label.c_str());
  }
  if (profile == "windows" || fitting) {
    bench.check(compared == triggering_corners, "compared %d events of %d corners", compared,
                triggering_corners);
    if (fitting) {
      std::printf("STUCK %d, fitted %d, phases 0x%x\n", stuck_count, fit_events, phases_seen);
      bench.check(fit_events > 20 && phases_seen == 0xfu, "too few fitted events or phases");
    }
  } else if (profile == "random") {
    for (int c = 0; c < 5; ++c) bench.check(counts[c] >= 5, "random run reached verdict kind %d only %d times", c,
                                            counts[c]);
    bench.check(compared > 200, "only %d events compared", compared);
  } else if (recovering) {
    std::printf("recovered %d, refused %d, GAP %d, OVERRANGE %d, first edge before t %d, peak before t %d, "
                "peaks at the span's start %d and %d, edges between t and the span %d\n",
                recovered_count, refused_count, gap_count, overrange_count, edge_before_count,
                peak_before_count, edge_boundary_count, peak_boundary_count, early_edge_count);
    bench.check(recovered_count > 50 && refused_count > 20 && gap_count > 5 && overrange_count > 5,
                "too few recovered, refused, GAP or OVERRANGE events");
    std::printf("STUCK %d, of them recovered %d\n", stuck_count, stuck_recovered_count);
    bench.check(stuck_count > 10 && stuck_recovered_count > 3, "too few STUCK events");
    bench.check(edge_before_count > 10 && peak_before_count > 10 && edge_boundary_count > 10 &&
                    peak_boundary_count > 10 && early_edge_count > 5,
                "too few edges and peaks around the trigger and the span's start");
    bench.check(compared > 200, "only %d events compared", compared);
  } else {
    // A lone pulse, noisy or saturated, never reads as pile-up
    bench.check(counts[0] + counts[1] + counts[2] == 0, "pile-up found on lone pulses");
    std::printf("saturated pulses %d\n", muons);
    bench.check(compared > 200 && muons > 30, "only %d events and %d muons", compared, muons);
  }
  return bench.finish();
}
