// Unit testbench of kp_fit against its reference fit_model.h
#include <cmath>
#include <random>
#include <string>
#include <vector>

#include "Vdut.h"
#include "fit_bench.h"
#include "fit_model.h"
#include "fit_templates.h"
#include "kp_tb.h"

namespace {

using fit::Event;
using fit::FitBench;
using fit::Setting;
using fit::Wide;
using fit::kBankWords;
using fit::kEndMax;
using fit::kEntries;
using fit::kLengthMax;
using fit::kStartMin;
using fit::kYMax;
using fit::kYMin;

constexpr double kNoiseLsb = 3.0;
constexpr double kLsb = 64.0;
constexpr int kFraction = 16;
constexpr int kDelay = 3;
constexpr int32_t kHigh = 32767;
constexpr int32_t kLow = -32768;

int64_t clamp_y(double value) {
  return std::max<int64_t>(kYMin, std::min<int64_t>(kYMax, std::llround(value)));
}

class FitTests {
 public:
  FitTests(int argc, char** argv)
      : harness_(argc, argv),
        bench_(harness_.bench()),
        noise_(bench_.random()),
        gamma_(fit::gamma_shape(), kFraction, kDelay),
        neutron_(fit::neutron_shape(), kFraction, kDelay) {}

  int run() {
    check_model();
    return kp::run_tests(bench_,
                         {
                             {"random", [this] { test_random(); }},
                             {"extremes", [this] { test_extremes(); }},
                             {"edges", [this] { test_edges(); }},
                             {"back_to_back", [this] { test_back_to_back(); }},
                             {"clear", [this] { test_clear(); }},
                             {"timing", [this] { test_timing(); }},
                             {"residual", [this] { test_residual(); }},
                             {"host", [this] { test_host(); }},
                             {"reset", [this] { test_reset(); }},
                         },
                         [this] { return harness_.note(); });
  }

 private:
  // Worked examples of the weight recipe and the features, checked before the
  // reference checks the design
  void check_model() {
    const std::vector<uint32_t> words = fit::weights_of({1, 2, 1, 0.5}, {1, 2, 1.5, 1});
    const int32_t w1[] = {13107, 26214, 13107, 6554};
    const int32_t w2[] = {-6141, -12282, 19447, 22517};
    for (int i = 0; i < 4; ++i) {
      bench_.check(fit::weight1(words[i]) == w1[i] && fit::weight2(words[i]) == w2[i],
                   "model: weights of the example, entry %d", i);
    }
    const fit::Sums s = fit::sums({6400, 12800, 9600, 6400}, words);
    const fit::Shortened r = fit::shorten(s);
    const fit::Features f = fit::features(s);
    bench_.check(s.c1 == 587196800 && s.c2 == 134288000 && s.energy == 337920000,
                 "model: sums of the example");
    bench_.check(r.shift == 5 && r.c1 == 18349900 && r.c2 == 4196500 && r.residual == 5112,
                 "model: shortening of the example");
    bench_.check(f.value[fit::kFitA] == 2293737 && f.value[fit::kFitB] == 524562 &&
                     f.value[fit::kFitEnergy] == 5156 && f.value[fit::kFitResidual] == 0,
                 "model: features of the example");
  }

  // Random picks

  int pick(int64_t limit) { return static_cast<int>(bench_.below(static_cast<uint64_t>(limit))); }
  bool coin() { return bench_.chance(50); }
  int any_bank() { return pick(2); }
  int any_phase() { return pick(fit::kPhases); }
  int any_entry() { return pick(kEntries); }
  int any_address() { return pick(kBankWords); }

  // A first offset that keeps the window's end within 1023
  int any_start(int length) { return kStartMin + pick(kEndMax + 2 - kStartMin - length); }

  // Settings and stimulus

  Setting random_window() {
    Setting s;
    s.enable = true;
    const int where = pick(10);
    s.start = kStartMin + (where < 6 ? pick(129) : where < 9 ? pick(365) : pick(1088));
    const int room = std::min(kLengthMax, kEndMax - s.start + 1);
    const int size = pick(10);
    s.length = size < 2 ? room : 1 + (size < 3 ? pick(std::min(room, 4)) : pick(room));
    return s;
  }

  // A fit that is off may hold any window the registers accept
  Setting cleared_window() {
    Setting s;
    s.enable = false;
    s.start = kStartMin + pick(1088);
    s.length = pick(kLengthMax + 1);
    return s;
  }

  double gaussian() { return std::normal_distribution<double>(0.0, 1.0)(noise_); }
  int64_t noise_sample() { return clamp_y(kLsb * kNoiseLsb * gaussian()); }

  // A template pulse of the given height whose crossing lies offset samples
  // after t
  void place_pulse(const Event& e, double amplitude, bool neutron, double offset) {
    const fit::Template& shape = neutron ? neutron_ : gamma_;
    for (int i = 0; i < e.setting.length; ++i) {
      const double x = e.setting.start + i - offset;
      const double lsb = amplitude * shape.at(x) + kNoiseLsb * gaussian();
      harness_.sample(e.window_cycle(i)) = clamp_y(kLsb * lsb);
    }
  }

  // A crossing inside the range of FINE[5:4] = phase
  double phase_offset(int phase) {
    const double within = std::uniform_real_distribution<double>(0.0, 16.0)(noise_);
    return (16.0 * phase + within) / 64.0;
  }

  // Window samples of one of several kinds. The stream around them stays
  // random over the whole range, so that a shifted window reads other values.
  void fill_window(const Event& e) {
    const int kind = pick(7);
    const int64_t level = coin() ? kYMax : kYMin;
    if (kind >= 5) {
      place_pulse(e, 40.0 + pick(8152), coin(), phase_offset(e.phase));
      return;
    }
    for (int i = 0; i < e.setting.length; ++i) {
      int64_t& y = harness_.sample(e.window_cycle(i));
      switch (kind) {
        case 1: y = pick(4001) - 2000; break;
        case 2: y = level; break;
        case 3: y = i % 2 == 0 ? level : -level; break;
        case 4: y = coin() ? kYMax : kYMin; break;
        default: break;
      }
    }
  }

  uint32_t random_word() {
    switch (pick(8)) {
      case 0: return fit::word_of(coin() ? kHigh : kLow, coin() ? kHigh : kLow);
      case 1: return fit::word_of(pick(2001) - 1000, pick(2001) - 1000);
      default: return static_cast<uint32_t>(bench_.random());
    }
  }

  void fill_bank(int bank) {
    for (int address = 0; address < kBankWords; ++address) {
      harness_.write(bank, address, random_word());
    }
  }

  void read_all() {
    for (int bank = 0; bank < 2; ++bank) {
      for (int address = 0; address < kBankWords; ++address) harness_.read(bank, address);
    }
  }

  // Every word of both banks known, and reads with no event, which give the
  // idle read latency
  void init_weights() {
    harness_.walk(0);
    harness_.walk(1, 0, true);
    fill_bank(0);
    fill_bank(1);
    for (int n = 0; n < 32; ++n) harness_.read(any_bank(), any_address());
    harness_.drain();
  }

  Event event_at(int slot, int phase, int bank, const Setting& setting, int64_t gap = 0) {
    Event e;
    e.slot = slot;
    e.phase = phase;
    e.bank = bank;
    e.setting = setting;
    e.start = harness_.earliest_start(slot) + gap;
    return e;
  }

  // The slot that can start first, the other one on a tie
  int next_slot(int last) const {
    return harness_.earliest_start(1 - last) <= harness_.earliest_start(last) ? 1 - last : last;
  }

  void random_host_traffic(const Event& e, int count) {
    for (int n = 0; n < count; ++n) {
      const int64_t at = e.start + pick(400);
      if (bench_.chance(60)) {
        harness_.read(any_bank(), any_address(), at);
      } else {
        harness_.write(any_bank(), any_address(), random_word(), at);
      }
    }
  }

  // A read of the event's own phase in its bank at the first sample, and one
  // of the other bank in the middle of the window
  void window_reads(const Event& e) {
    const int64_t first = e.window_cycle(0);
    harness_.read(e.bank, e.phase * kEntries + any_entry(), first);
    if (e.setting.length < 8) return;
    harness_.read(1 - e.bank, any_address(), first + e.setting.length / 2);
  }

  // Tests

  void test_random() {
    init_weights();
    int slot = 0;
    for (int n = 0; n < 2500; ++n) {
      slot = coin() ? next_slot(slot) : any_bank();
      const Setting setting = bench_.chance(10) ? cleared_window() : random_window();
      const int64_t gap = bench_.chance(30) ? 0 : pick(300);
      Event e = event_at(slot, any_phase(), any_bank(), setting, gap);
      if (setting.enable) fill_window(e);
      random_host_traffic(harness_.add_event(e), pick(4));
    }
    harness_.drain();
    bench_.check(harness_.fitted > 2000 && harness_.reads_checked > 1500,
                 "too few events or reads");
  }

  // Samples and words that give the first sum exactly (the second with second
  // set) and add nothing to the other one
  struct Exact {
    std::vector<int64_t> y;
    std::vector<uint32_t> words;
  };

  static void exact_sum(Wide target, bool second, Exact& out) {
    const int64_t sign = target < 0 ? -1 : 1;
    const Wide size = target < 0 ? -target : target;
    const Wide full = static_cast<Wide>(kHigh) * kYMax;
    const int64_t count = static_cast<int64_t>(size / full);
    const Wide rest = size - count * full;
    auto add = [&](int64_t y, int32_t w) {
      out.y.push_back(sign * y);
      out.words.push_back(second ? fit::word_of(0, w) : fit::word_of(w, 0));
    };
    for (int64_t i = 0; i < count; ++i) add(kYMax, kHigh);
    add(static_cast<int64_t>(rest / kHigh), kHigh);
    add(static_cast<int64_t>(rest % kHigh), 1);
  }

  // Writes the words into one phase, then fits the samples with them
  void exact_event(int bank, const Exact& x, int& slot) {
    const int phase = any_phase();
    harness_.drain();
    for (size_t i = 0; i < x.words.size(); ++i) {
      harness_.write(bank, phase * kEntries + static_cast<int>(i), x.words[i]);
    }
    harness_.drain();
    Setting s;
    s.enable = true;
    s.length = static_cast<int>(x.y.size());
    s.start = any_start(s.length);
    slot = next_slot(slot);
    Event e = event_at(slot, phase, bank, s);
    for (int i = 0; i < s.length; ++i) {
      harness_.sample(e.window_cycle(i)) = x.y[static_cast<size_t>(i)];
    }
    harness_.add_event(e);
  }

  static uint32_t extreme_word(int bank, int phase, int i) {
    const bool even = i % 2 == 0;
    switch (bank * fit::kPhases + phase) {
      case 0: return fit::word_of(kLow, kLow);
      case 1: return fit::word_of(kHigh, kHigh);
      case 2: return fit::word_of(even ? kHigh : kLow, even ? kLow : kHigh);
      case 3: return fit::word_of(kHigh, kLow);
      case 4: return fit::word_of(kLow, kHigh);
      case 5: return fit::word_of(even ? kLow : kHigh, even ? kLow : kHigh);
      case 6: return fit::word_of((i / 3) % 2 ? kHigh : kLow, (i / 5) % 2 ? kHigh : kLow);
      default: return 0u;
    }
  }

  void test_extremes() {
    init_weights();
    for (int bank = 0; bank < 2; ++bank) {
      for (int phase = 0; phase < fit::kPhases; ++phase) {
        for (int i = 0; i < kEntries; ++i) {
          harness_.write(bank, phase * kEntries + i, extreme_word(bank, phase, i));
        }
      }
    }
    harness_.drain();

    // Full-scale samples of both signs against each pattern
    const int lengths[] = {128, 64, 17, 16, 15, 1, 0};
    int slot = 0;
    for (int bank = 0; bank < 2; ++bank) {
      for (int phase = 0; phase < fit::kPhases; ++phase) {
        for (int kind = 0; kind < 5; ++kind) {
          for (int length : lengths) {
            Setting s;
            s.enable = true;
            s.length = length != 0 ? length : 1 + pick(kLengthMax);
            s.start = any_start(s.length);
            slot = next_slot(slot);
            Event e = event_at(slot, phase, bank, s);
            for (int i = 0; i < s.length; ++i) {
              const bool even = i % 2 == 0;
              const int64_t y = kind == 0   ? kYMax
                                : kind == 1 ? kYMin
                                : kind == 2 ? (even ? kYMax : kYMin)
                                : kind == 3 ? (even ? kYMin : kYMax)
                                            : (coin() ? kYMax : kYMin);
              harness_.sample(e.window_cycle(i)) = y;
            }
            harness_.add_event(e);
          }
        }
      }
    }

    // FIT_A and FIT_B at their clamps and the shortening's shift at its steps,
    // one sum at a time and both together
    const Wide clamp_edge = static_cast<Wide>(1) << 39;
    const Wide short_edge = static_cast<Wide>(1) << 25;
    const Wide targets[] = {clamp_edge - 1,      clamp_edge - 256,  clamp_edge,
                            clamp_edge + 255,    -clamp_edge,       -clamp_edge - 1,
                            -clamp_edge + 255,   -clamp_edge - 256, short_edge - 1,
                            short_edge,          -short_edge,       -short_edge - 1,
                            2 * short_edge - 1,  2 * short_edge,    0,
                            1,                   -1};
    int bank = 0;
    for (Wide target : targets) {
      for (int second = 0; second < 2; ++second) {
        Exact x;
        exact_sum(target, second != 0, x);
        exact_event(bank, x, slot);
        bank = 1 - bank;
      }
    }
    const Wide pairs[][2] = {{short_edge - 1, short_edge},
                             {short_edge, -short_edge},
                             {-short_edge - 1, short_edge - 1},
                             {clamp_edge, -clamp_edge - 1}};
    for (const auto& pair : pairs) {
      Exact x;
      exact_sum(pair[0], false, x);
      exact_sum(pair[1], true, x);
      exact_event(bank, x, slot);
      bank = 1 - bank;
    }

    // The largest energy, with zero weights
    Exact top;
    top.y.assign(kLengthMax, kYMax);
    top.words.assign(kLengthMax, 0u);
    exact_event(bank, top, slot);
    harness_.drain();

    // Within |y| < 2^20 the energy is at most 2^31 - 4096 after its shift, and R
    // stays below E, so these five are the clamps that can be reached
    const auto& hits = harness_.clamp_hits;
    bench_.check(hits[fit::kFitA][0] > 0 && hits[fit::kFitA][1] > 0 && hits[fit::kFitB][0] > 0 &&
                     hits[fit::kFitB][1] > 0 && hits[fit::kFitResidual][0] > 0,
                 "a reachable clamp was not hit");
  }

  void test_edges() {
    init_weights();
    int slot = 0;
    auto add = [&](const Setting& s, int phase, int bank) {
      slot = next_slot(slot);
      harness_.add_event(event_at(slot, phase, bank, s));
      if (bench_.chance(20)) {
        slot = next_slot(slot);
        harness_.add_event(event_at(slot, any_phase(), any_bank(), cleared_window()));
      }
    };

    // The earliest starts with each phase, bank and slot
    const int lengths[] = {1, 2, 3, 64, 127, 128};
    for (int start = kStartMin; start <= kStartMin + 2; ++start) {
      for (int phase = 0; phase < fit::kPhases; ++phase) {
        for (int bank = 0; bank < 2; ++bank) {
          for (int length : lengths) {
            add(Setting{true, start, length}, phase, bank);
            add(Setting{true, start, length}, phase, bank);
          }
        }
      }
    }

    // Windows that end at 1023
    const int last_lengths[] = {1, 2, 3, 63, 64, 65, 127, 128};
    for (int length : last_lengths) {
      for (int phase = 0; phase < fit::kPhases; ++phase) {
        add(Setting{true, kEndMax + 1 - length, length}, phase, any_bank());
      }
    }

    // FIT_LEN 1 and 128 anywhere
    for (int n = 0; n < 100; ++n) {
      const int length = n % 2 == 0 ? 1 : kLengthMax;
      add(Setting{true, any_start(length), length}, any_phase(), any_bank());
    }
    harness_.drain();
  }

  void test_back_to_back() {
    init_weights();
    int slot = 0;
    int bank = 0;
    for (int n = 0; n < 2000; ++n) {
      slot = next_slot(slot);
      if (bench_.chance(70)) bank = 1 - bank;
      Setting s = bench_.chance(10) ? cleared_window() : random_window();
      if (s.enable && bench_.chance(40)) s.length = std::min(s.length, 1 + pick(8));
      Event e = event_at(slot, any_phase(), bank, s);
      if (s.enable) fill_window(e);
      const Event added = harness_.add_event(e);
      if (s.enable && bench_.chance(30)) window_reads(added);
      if (bench_.chance(10)) random_host_traffic(added, 1);
    }
    harness_.drain();
  }

  void test_clear() {
    init_weights();
    int slot = 0;
    int cleared = 0;
    for (int n = 0; n < 1500; ++n) {
      slot = next_slot(slot);
      const bool off = bench_.chance(60);
      Setting s = off ? cleared_window() : random_window();
      if (!off && coin()) s.length = std::min(s.length, 16);
      Event e = event_at(slot, any_phase(), any_bank(), s, bench_.chance(70) ? 0 : pick(20));
      if (s.enable) fill_window(e);
      harness_.add_event(e);
      cleared += off ? 1 : 0;
    }
    harness_.drain();
    bench_.check(cleared > 700, "only %d events with FIT clear", cleared);
  }

  void test_timing() {
    init_weights();
    int slot = 0;
    for (int length = 1; length <= kLengthMax; ++length) {
      for (int phase = 0; phase < fit::kPhases; ++phase) {
        const Setting s{true, coin() ? kStartMin : any_start(length), length};
        slot = next_slot(slot);
        Event e = event_at(slot, phase, any_bank(), s);
        fill_window(e);
        harness_.add_event(e);
        if (bench_.chance(25)) {
          slot = next_slot(slot);
          harness_.add_event(event_at(slot, phase, any_bank(), cleared_window()));
        }
      }
    }
    harness_.drain();
  }

  // Template pulses fitted with the recipe's weights, and the shortening
  // error of R against the exact residual
  struct Worst {
    double ratio = 0.0;
    double amplitude = 0.0;
  };

  struct Config {
    int bank;
    Setting window;
    Worst noise;   // against a quarter of the noise energy, up to 6,000 LSB
    Worst energy;  // against 2^-16 of E
  };

  void residual_figures(const Event& e, Config& c, double& worst_e23) {
    const fit::Shortened r = fit::shorten(e.sums);
    const Wide error = fit::shortening_error(e.sums, r);
    const double size =
        static_cast<double>(error < 0 ? -error : error) / std::ldexp(1.0, fit::kPlaneShift);
    const double noise = e.setting.length * std::pow(kLsb * kNoiseLsb, 2.0) / 4.0;
    const double energy = static_cast<double>(e.sums.energy);
    const double by_noise = size / noise;
    const double by_energy = size * 65536.0 / energy;
    if (e.amplitude <= 6000.0) {
      bench_.check(by_noise < 1.0,
                   "shortening error %.0f of a %.0f LSB pulse reaches a quarter of the noise "
                   "energy %.0f (FIT_LEN %d)",
                   size, e.amplitude, noise, e.setting.length);
      if (by_noise > c.noise.ratio) c.noise = {by_noise, e.amplitude};
    }
    bench_.check(by_energy < 1.0,
                 "shortening error %.0f of a %.0f LSB pulse reaches 2^-16 of E %.0f", size,
                 e.amplitude, energy);
    if (by_energy > c.energy.ratio) c.energy = {by_energy, e.amplitude};
    worst_e23 = std::max(worst_e23, size * std::ldexp(1.0, 23) / energy);
  }

  void test_residual() {
    std::vector<Config> configs = {{0, Setting{true, -4, 64}, {}, {}},
                                   {1, Setting{true, -8, 128}, {}, {}}};
    for (const Config& c : configs) {
      for (int phase = 0; phase < fit::kPhases; ++phase) {
        const std::vector<uint32_t> words = fit::phase_weights(gamma_, neutron_, c.window, phase);
        for (int i = 0; i < kEntries; ++i) {
          const uint32_t unused = static_cast<uint32_t>(bench_.random());
          const uint32_t word = i < c.window.length ? words[static_cast<size_t>(i)] : unused;
          harness_.write(c.bank, phase * kEntries + i, word);
        }
      }
    }
    harness_.set_source([this] { return noise_sample(); });
    harness_.drain();

    int pulses = 0;
    double worst_e23 = 0.0;
    harness_.on_fitted = [&](const Event& e) {
      residual_figures(e, configs[static_cast<size_t>(e.bank)], worst_e23);
      ++pulses;
    };
    int slot = 0;
    const int steps = 160;
    for (int step = 0; step < steps; ++step) {
      const double amplitude = 40.0 * std::pow(8191.0 / 40.0, step / (steps - 1.0));
      for (const Config& c : configs) {
        for (int neutron = 0; neutron < 2; ++neutron) {
          slot = next_slot(slot);
          Event e = event_at(slot, any_phase(), c.bank, c.window, pick(40));
          e.amplitude = amplitude;
          place_pulse(e, amplitude, neutron != 0, phase_offset(e.phase));
          harness_.add_event(e);
        }
      }
    }
    harness_.drain();
    harness_.on_fitted = nullptr;

    char text[400];
    std::snprintf(text, sizeof text,
                  "; %d pulses, shortening error at most %.3f of a quarter of the noise energy up "
                  "to 6,000 LSB (FIT_LEN 64, at %.0f LSB) and %.3f (FIT_LEN 128, at %.0f LSB), "
                  "at most %.4f of 2^-16 of E (FIT_LEN 64) and %.4f (FIT_LEN 128), %.2f of 2^-23",
                  pulses, configs[0].noise.ratio, configs[0].noise.amplitude,
                  configs[1].noise.ratio, configs[1].noise.amplitude, configs[0].energy.ratio,
                  configs[1].energy.ratio, worst_e23);
    harness_.extra_note = text;
    bench_.check(pulses == 4 * steps, "only %d pulses fitted", pulses);
  }

  bool bank_is(int bank, uint32_t value) const {
    for (int address = 0; address < kBankWords; ++address) {
      if (!harness_.known(bank, address) || harness_.word(bank, address) != value) return false;
    }
    return true;
  }

  void test_host() {
    // Idle reads of words never written, then both walks, read back as 0
    for (int n = 0; n < 16; ++n) harness_.read(n % 2, any_address());
    harness_.walk(0);
    harness_.walk(1, 0, true);
    harness_.drain();
    bench_.check(bank_is(0, 0) && bank_is(1, 0), "walks left words unknown");
    read_all();
    harness_.drain();

    // Bursts of writes as a broadcast sends them, then every word read back
    fill_bank(0);
    fill_bank(1);
    read_all();
    harness_.drain();

    // Reads right after writes of the same word, and random mixes
    for (int n = 0; n < 600; ++n) {
      const int bank = any_bank();
      const int address = any_address();
      if (coin()) {
        harness_.write(bank, address, random_word());
        harness_.read(bank, address);
      } else if (coin()) {
        harness_.read(bank, address);
      } else {
        harness_.write(bank, address, random_word());
      }
    }
    harness_.drain();

    // A walk of a bank full of ones, then a partial rewrite
    for (int address = 0; address < kBankWords; ++address) harness_.write(1, address, 0xffffffffu);
    harness_.walk(1, 0, true);
    for (int n = 0; n < 100; ++n) harness_.write(1, any_address(), random_word());
    read_all();
    harness_.drain();

    // Events on one bank with reads of both banks during their windows, and
    // writes and a walk of the other bank meanwhile; then the banks swap roles
    int slot = 0;
    for (int busy = 0; busy < 2; ++busy) {
      const int free = 1 - busy;
      for (int n = 0; n < 60; ++n) {
        Setting s = random_window();
        if (n % 3 == 0) s = Setting{true, kStartMin + pick(64), kLengthMax};
        slot = next_slot(slot);
        const Event e = harness_.add_event(event_at(slot, any_phase(), busy, s, pick(50)));
        const int64_t first = e.window_cycle(0);
        const int length = e.setting.length;

        // A read of the held bank waits out the window, so the other bank's
        // accesses go first in every second event
        if (n % 2 == 1) {
          for (int k = 0; k < 4; ++k) {
            const int64_t at = first + k * length / 4;
            harness_.read(free, any_address(), at);
            harness_.write(free, any_address(), random_word(), at);
          }
        }
        const int64_t inside[] = {first, first + 2 + pick(8), first + pick(length)};
        for (int64_t at : inside) {
          harness_.read(busy, e.phase * kEntries + any_entry(), at);
          harness_.read(busy, any_address(), at);
        }
        if (n == 30) harness_.walk(free, first);
      }
      harness_.drain();
      for (int address = 0; address < kBankWords; ++address) {
        if (bench_.chance(30)) harness_.write(free, address, random_word());
      }
      harness_.drain();
    }
    read_all();
    harness_.drain();
    bench_.check(harness_.held_wait.count >= 150 && harness_.free_read.count >= 100 &&
                     harness_.reads_checked >= 5000,
                 "too few reads of each kind: %" PRId64 " of a held bank, %" PRId64
                 " of the other bank in a window, %" PRId64 " in all",
                 harness_.held_wait.count, harness_.free_read.count, harness_.reads_checked);
  }

  void test_reset() {
    init_weights();
    int slot = 0;
    const int rounds = 80;
    for (int round = 0; round < rounds; ++round) {
      const int bank = any_bank();
      const int other = 1 - bank;
      Setting s = random_window();
      s.length = std::max(s.length, 16);
      s.start = std::min(s.start, kEndMax + 1 - s.length);
      if (s.start > 200) s.start = kStartMin + pick(200);
      slot = next_slot(slot);
      Event e = event_at(slot, any_phase(), bank, s);
      fill_window(e);
      const Event added = harness_.add_event(e);
      const int64_t first = added.window_cycle(0);

      // In the window, in the residual, just after s_start, while a read of
      // the bank waits, or while a walk of the other bank runs
      int64_t at = 0;
      switch (round % 5) {
        case 0: at = first + pick(s.length); break;
        case 1: at = added.last_cycle() + 1 + pick(20); break;
        case 2: at = added.start + 1 + pick(3); break;
        case 3:
          harness_.read(bank, added.phase * kEntries + any_entry(), first);
          at = first + 2 + pick(s.length);
          break;
        default:
          harness_.walk(other, added.start);
          at = added.start + 20 + pick(200);
          break;
      }
      const int64_t length = 1 + pick(4);
      harness_.add_reset(at, at + length - 1);

      // A host access in the first cycle after the reset, a new event in the
      // next few and two more behind it
      const int64_t after = at + length;
      if (coin()) {
        harness_.read(bank, any_address(), after);
      } else {
        harness_.write(other, any_address(), random_word(), after);
      }
      Setting next = random_window();
      if (coin()) next.start = kStartMin;
      next.length = std::min(next.length, kEndMax + 1 - next.start);
      slot = any_bank();
      Event fresh = event_at(slot, any_phase(), bank, next, pick(3));
      fill_window(fresh);
      harness_.add_event(fresh);
      for (int n = 0; n < 2; ++n) {
        slot = next_slot(slot);
        Event more = event_at(slot, any_phase(), bank,
                              bench_.chance(20) ? cleared_window() : random_window());
        if (more.setting.enable) fill_window(more);
        harness_.add_event(more);
      }
      for (int n = 0; n < 8; ++n) harness_.read(any_bank(), any_address());
      harness_.drain();

      // A walk cut by the reset leaves its bank unknown
      bool whole = true;
      for (int address = 0; address < kBankWords; ++address) {
        whole = whole && harness_.known(other, address);
      }
      if (!whole) {
        harness_.walk(other);
        fill_bank(other);
        harness_.drain();
      }
    }
  }

  FitBench harness_;
  kp::Bench<Vdut>& bench_;
  std::mt19937_64 noise_;
  fit::Template gamma_;
  fit::Template neutron_;
};

}  // namespace

int main(int argc, char** argv) {
  FitTests tests(argc, argv);
  return tests.run();
}
