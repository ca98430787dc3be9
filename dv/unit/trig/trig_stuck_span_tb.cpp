// Stuck bits judged over each event's span with the lane windows off, at the
// use-case noise and settings. span: a bit sticks between two events at 1 Mcps,
// and every later event is STUCK, no earlier one. edges: a bit stuck at 0 or 1
// under pulses just below and just above each edge of its block. loose: a bit
// that sticks and comes free wherever the pulses are. hold_edges: bit 2
// sticking or coming free just before and after each edge of a span and of the
// hold windows that reach it. inside: directed lanes on both sides of each
// threshold of the inside rules, then bits 5 to 12 sticking and coming free
// across the span under pulses of the use-case shapes, bit 9 lifting tails for
// good, and clean pulses. directed: the directed lanes alone.
#include "../fe/kp_fault_model.h"
#include "../fe/kp_fe_check.h"
#include "Vdut.h"
#include "kp_slot_meta.h"
#include "kp_stuck_model.h"
#include "kp_tb.h"
#include "kp_trig_model.h"
#include "kp_trig_tb.h"

namespace {

constexpr int kReasonStuck = 0;
constexpr int kSpanFirst = -8;
constexpr int kSpanLast = 199;
constexpr int kPuThrLsb = 16;
constexpr int kPuThrMask = 0x3fff;
constexpr int kFaultWord = 15;
constexpr int kNoiseBitsLsb = 24;

// The use cases' pulses: rise 1, fast 3 and slow 40 samples, with 5% of the
// gamma and 25% of the neutron in the slow part
constexpr double kShapeRise = 1.0;
constexpr double kShapeFast = 3.0;
constexpr double kShapeSlow = 40.0;
constexpr double kGammaSlow = 0.05;
constexpr double kNeutronSlow = 0.25;

// The settings of the use-case tests: 200-sample total gate from -8, short
// gate to 12, tails from 13, 30 and 60, peak window [-4, 20]
kp::ChannelConfig use_case_config(int level_lsb) {
  kp::ChannelConfig config;
  config.other.assign(16, 0);
  config.enable = true;
  config.bl_log2 = 6;
  config.arm_thr = 40;
  config.freeze_timeout = 256;
  config.cfd_fraction = 16;
  config.cfd_delay_field = 3;
  config.arm_timeout = 32;
  config.holdoff = 64;
  const int starts[kp::ChannelConfig::kWindows] = {kSpanFirst, -8, 13, 30, 60, -4};
  const int ends[kp::ChannelConfig::kWindows] = {kSpanLast, 12, kSpanLast, kSpanLast, kSpanLast, 20};
  for (int window = 0; window < kp::ChannelConfig::kWindows; ++window) {
    config.gate_start[window] = starts[window];
    config.gate_end[window] = ends[window];
  }
  config.other[10] = 40;
  config.other[11] = 0x3FFFu << 16;
  config.other[13] = static_cast<uint32_t>(level_lsb * 64) & 0xFFFFFu;
  config.other[14] = 0xFFFF;
  return config;
}

// Stretches of samples over which one bit is forced
struct StuckFault {
  int bit = 0;
  bool value = false;
  std::vector<std::pair<int64_t, int64_t>> stretches;

  bool covers(int64_t k) const {
    for (const auto& stretch : stretches) {
      if (k >= stretch.first && k <= stretch.second) return true;
    }
    return false;
  }
};

struct EventSeen {
  int64_t t = 0;
  bool stuck = false;
  kp::SpanVerdict want;
  int altered = 0;
  int valid = 0;
  bool hold_three = false;
  int baseline = 0;
};

// The offsets of the span's first and last sample: the enabled gates, since
// these runs have no fit window
std::pair<int, int> span_offsets(const kp::ChannelConfig& config) {
  std::pair<int, int> span{0, 0};
  bool any = false;
  for (int window = 0; window < kp::ChannelConfig::kWindows - 1; ++window) {
    if (config.gate_end[window] < config.gate_start[window]) continue;
    span.first = any ? std::min(span.first, config.gate_start[window]) : config.gate_start[window];
    span.second = any ? std::max(span.second, config.gate_end[window]) : config.gate_end[window];
    any = true;
  }
  return span;
}

std::string rules_named(const kp::SpanVerdict& verdict) {
  const std::pair<bool, const char*> rules[] = {{verdict.by_whole, "whole span"},
                                                {verdict.by_hold, "hold window"},
                                                {verdict.by_tail, "stuck to the end"},
                                                {verdict.by_saw, "sawtooth"},
                                                {verdict.by_fall, "sudden fall"},
                                                {verdict.by_spike, "spike"},
                                                {verdict.by_flat, "flat top"},
                                                {verdict.by_offset, "offset start"},
                                                {verdict.by_shelf, "shelf"},
                                                {verdict.by_flat_fall, "fall between flats"},
                                                {verdict.by_flat_spike, "spike between flats"},
                                                {verdict.by_concave, "concave fall"},
                                                {verdict.by_kink, "kink in the fall"},
                                                {verdict.by_below, "below the baseline"},
                                                {verdict.by_baseline_fall, "fall to the baseline"},
                                                {verdict.by_flat_rise, "rise between flats"},
                                                {verdict.by_odd_fall, "odd fall"},
                                                {verdict.by_offset_before, "offset before the pulse"}};
  std::string names;
  for (const auto& rule : rules) {
    if (!rule.first) continue;
    names += names.empty() ? "" : ", ";
    names += rule.second;
  }
  return names.empty() ? "none" : names;
}

// Events that exactly one rule for a bit moving inside the span decides, by rule
struct AloneTally {
  static constexpr int kRules = 16;
  static constexpr int kSpike = 3;
  static constexpr const char* kNames[kRules] = {
      "stuck to the end",     "sawtooth",           "sudden fall",         "spike",
      "flat top",             "offset start",       "shelf",               "fall between flats",
      "spike between flats",  "concave fall",       "kink in the fall",    "below the baseline",
      "fall to the baseline", "rise between flats", "odd fall",            "offset before the pulse"};
  int counts[kRules] = {};
  int fired[kRules] = {};

  void add(const kp::SpanVerdict& want) {
    const bool rules[kRules] = {want.by_tail,       want.by_saw,          want.by_fall,       want.by_spike,
                                want.by_flat,       want.by_offset,       want.by_shelf,      want.by_flat_fall,
                                want.by_flat_spike, want.by_concave,      want.by_kink,       want.by_below,
                                want.by_baseline_fall, want.by_flat_rise, want.by_odd_fall,   want.by_offset_before};
    const bool alone = !want.by_whole && !want.by_hold && want.inside_count() == 1;
    for (int rule = 0; rule < kRules; ++rule) {
      fired[rule] += rules[rule];
      counts[rule] += alone && rules[rule];
    }
  }

  // The rules met at all, as "name N (M alone)"
  std::string met() const {
    std::string names;
    for (int rule = 0; rule < kRules; ++rule) {
      if (fired[rule] == 0) continue;
      names += names.empty() ? "" : ", ";
      names += std::string(kNames[rule]) + " " + std::to_string(fired[rule]) + " (" + std::to_string(counts[rule]) +
               " alone)";
    }
    return names.empty() ? "none" : names;
  }

  void print() const {
    for (int rule = 0; rule < kRules; ++rule) {
      std::printf("%s: met by %d events, %d of them by it alone\n", kNames[rule], fired[rule], counts[rule]);
    }
  }
};

// One run of the channel from reset with one set over a prepared lane; clean
// holds the lane before any fault. The reference gives the triggers and the
// baselines, and each trigger is matched to its close in order.
std::vector<EventSeen> run_samples(kp::Bench<Vdut>& bench, std::mt19937_64& rng, const kp::ChannelConfig& config,
                                   const std::vector<kp::Sample>& samples, const std::vector<int>& clean) {
  Vdut& dut = *bench.dut;
  const int64_t cycles = static_cast<int64_t>(samples.size()) - 1;
  kp::reset_channel(bench);
  kp::ChannelState state;
  state.shadows.push_back(config);
  std::vector<kp::ChannelCycle> records(static_cast<size_t>(cycles) + 2);
  std::vector<kp::Bits> metas(static_cast<size_t>(cycles) + 2);
  auto release_delay = [&]() -> int64_t { return 2 + static_cast<int64_t>(rng() % 5); };
  auto same_config = [&]() { return config; };

  dut.rst_n = 1;
  for (int64_t k = 0; k <= cycles; ++k) {
    const int64_t cycle = k - 1;
    kp::ChannelControl control;
    control.commit = cycle == 2;
    const kp::ChannelCycle seen =
        kp::drive_channel(bench, state, k, samples[static_cast<size_t>(k)], control, release_delay, same_config);
    if (cycle >= 0) records[static_cast<size_t>(cycle)] = seen;

    bench.tick();
    metas[static_cast<size_t>(k)] = kp::get(dut.slot_meta, 2 * kp::kMetaWidth);
  }

  kp::ChannelModel model(kp::reset_config());
  std::vector<int> baselines;
  const int64_t last_index = cycles - kp::kLiveLag - 1;
  for (int64_t n = 0; n <= last_index; ++n) {
    const kp::ChannelCycle& at_arm = records[static_cast<size_t>(n + kp::kArmLag)];
    model.step(n, kp::channel_inputs(state, samples[static_cast<size_t>(n)], true, at_arm));
    baselines.push_back(model.fe().baseline_at(n));
  }

  const int pu_thr = static_cast<int>((config.other[11] >> kPuThrLsb) & kPuThrMask);
  const int noise_bits = static_cast<int>((config.other[kFaultWord] >> kNoiseBitsLsb) & 3u);
  const std::pair<int, int> span = span_offsets(config);
  std::vector<EventSeen> events;
  size_t matched = 0;
  for (const kp::TriggerEvent& want : model.triggers()) {
    if (matched >= state.closes.size()) break;
    const int64_t cycle = state.closes[matched].first;
    const int slot = state.closes[matched].second;
    ++matched;
    const int64_t first = want.t + span.first;
    const int64_t last = want.t + span.second;
    if (last > last_index) break;
    EventSeen event;
    event.t = want.t;
    event.baseline = baselines[static_cast<size_t>(want.t)];
    event.stuck = (kp::meta_field(metas[static_cast<size_t>(cycle + 1)], slot, kp::kMetaReason, 12) >>
                   kReasonStuck) & 1u;
    auto y = [&](int64_t j) {
      return 64 * static_cast<int64_t>(samples[static_cast<size_t>(j)].x) - baselines[static_cast<size_t>(j)];
    };
    event.want = kp::span_stuck(samples, y, want.t, first, last, pu_thr, last + 1);
    event.want.by_span = event.want.stuck;
    event.want.by_hold = kp::hold_stuck(samples, first, last, noise_bits);
    event.hold_three = kp::hold_stuck(samples, first, last, 3);
    event.want.stuck = event.want.stuck || event.want.by_hold;
    bench.check(event.stuck == event.want.stuck, "STUCK %d at close of the trigger at sample %" PRId64 " (rules: %s)",
                event.stuck, want.t, rules_named(event.want).c_str());
    for (int64_t j = std::max<int64_t>(first, 0); j <= last; ++j) {
      if (!samples[static_cast<size_t>(j)].valid) continue;
      ++event.valid;
      event.altered += samples[static_cast<size_t>(j)].x != clean[static_cast<size_t>(j)];
    }
    events.push_back(event);
  }
  return events;
}

// One run over a stream with pulses started at their cycles and a bit forced
// over the fault's stretches. With shapes given, pulse i has the use-case
// neutron shape where it is set and the gamma shape where it is clear;
// otherwise the stream draws one.
std::vector<EventSeen> run_segment(kp::Bench<Vdut>& bench, std::mt19937_64& rng, const kp::ChannelConfig& config,
                                   kp::Stream& stream, const std::vector<std::pair<int64_t, double>>& pulses,
                                   int64_t cycles, const StuckFault& fault,
                                   const std::vector<bool>* neutron = nullptr) {
  std::vector<kp::Sample> samples;
  std::vector<int> clean;
  size_t next_pulse = 0;
  for (int64_t k = 0; k <= cycles; ++k) {
    while (next_pulse < pulses.size() && pulses[next_pulse].first == k) {
      const double amplitude = pulses[next_pulse].second;
      if (neutron == nullptr) {
        stream.add_pulse(0.5, amplitude);
      } else {
        const double slow = (*neutron)[next_pulse] ? kNeutronSlow : kGammaSlow;
        stream.add_pulse(0.5, amplitude * (1 - slow), kShapeRise, kShapeFast);
        stream.add_pulse(0.5, amplitude * slow, kShapeRise, kShapeSlow);
      }
      ++next_pulse;
    }
    kp::Sample sample = stream.next();
    clean.push_back(sample.x);
    if (fault.covers(k)) kp::force_bit(sample, fault.bit, fault.value);
    samples.push_back(sample);
  }
  return run_samples(bench, rng, config, samples, clean);
}

// A bit that sticks between two events under Poisson pulses
void stuck_span(kp::Bench<Vdut>& bench) {
  constexpr int kSegments = 8;
  constexpr int64_t kCycles = 40000;
  std::mt19937_64 rng(bench.random());
  int64_t before_fault = 0;
  int64_t after_fault = 0;
  int64_t after_small = 0;
  int64_t flagged_after = 0;
  int64_t flagged_before = 0;
  int64_t phantom = 0;
  int64_t phantom_flagged = 0;

  for (int segment = 0; segment < kSegments; ++segment) {
    // Low bits under small and large pulses, high bits under large ones, and
    // the last segment without a fault
    const bool low_bits = segment % 2 == 0;
    const bool faulty = segment != kSegments - 1;
    const int stuck_bit = low_bits ? static_cast<int>(rng() % 6) : 6 + static_cast<int>(rng() % 4);
    const bool stuck_value = (rng() & 1) != 0;
    const int level = 150 + static_cast<int>(rng() % 1350);
    kp::StreamShape shape;
    shape.pulse_rate = 0;
    shape.noise = 3;
    shape.level = level;
    shape.decay_min = 20;
    shape.decay_max = 120;
    kp::Stream stream(shape, rng());

    // Poisson arrivals at one in 500 samples, and the fault in the middle of
    // a quiet stretch of at least 600 samples after the first third
    std::vector<std::pair<int64_t, double>> pulses;
    std::exponential_distribution<double> gap(1.0 / 500);
    for (double at = 300 + gap(rng); at < kCycles - 400; at += gap(rng)) {
      const bool small = low_bits && (rng() & 1) != 0;
      const double amplitude = small ? 200 + static_cast<double>(rng() % 300)
                                     : 3000 + static_cast<double>(rng() % 3000);
      pulses.push_back({static_cast<int64_t>(at), amplitude});
    }
    int64_t fault_at = kCycles + 1;
    for (size_t i = 0; faulty && i + 1 < pulses.size(); ++i) {
      if (pulses[i].first > kCycles / 3 && pulses[i + 1].first - pulses[i].first >= 600) {
        fault_at = pulses[i].first + 300;
        break;
      }
    }
    bench.check(!faulty || fault_at < kCycles, "no quiet stretch for the fault in segment %d", segment);

    const StuckFault fault{stuck_bit, stuck_value, {{fault_at, kCycles + 1}}};
    const std::vector<EventSeen> events =
        run_segment(bench, rng, use_case_config(level), stream, pulses, kCycles, fault);
    for (const EventSeen& event : events) {
      const int64_t first = event.t + kSpanFirst;
      const int64_t last = event.t + kSpanLast;
      if (last < fault_at) {
        ++before_fault;
        flagged_before += event.stuck;
        bench.check(!event.stuck, "event at sample %" PRId64 " before the fault is STUCK", event.t);
      } else if (first > fault_at) {
        // A stuck bit of weight 64 or more turns the noise on a pulse tail that
        // crosses one of its edges into steps that can arm the channel. Such an
        // event has no pulse of its own and is counted apart.
        double amplitude = 0;
        for (const auto& pulse : pulses) {
          if (pulse.first >= event.t - 20 && pulse.first <= event.t) amplitude = std::max(amplitude, pulse.second);
        }
        if (amplitude == 0) {
          ++phantom;
          phantom_flagged += event.stuck;
          continue;
        }
        ++after_fault;
        flagged_after += event.stuck;
        bench.check(event.stuck, "event at sample %" PRId64 " after bit %d stuck at %d is not STUCK", event.t,
                    stuck_bit, stuck_value);
        if (amplitude < 1000) ++after_small;
      }
      if (bench.errors() > 20) bench.fatal("too many mismatches");
    }
  }

  std::printf("events before the fault %lld (STUCK %lld), after it %lld (STUCK %lld, small pulses %lld)\n",
              static_cast<long long>(before_fault), static_cast<long long>(flagged_before),
              static_cast<long long>(after_fault), static_cast<long long>(flagged_after),
              static_cast<long long>(after_small));
  std::printf("events armed by the stuck bit itself %lld (STUCK %lld)\n", static_cast<long long>(phantom),
              static_cast<long long>(phantom_flagged));
  bench.check(before_fault > 150 && after_fault > 150 && after_small > 40,
              "too few events: %lld before the fault, %lld after, %lld small after",
              static_cast<long long>(before_fault), static_cast<long long>(after_fault),
              static_cast<long long>(after_small));
}

// Where a pulse's true peak lies against the block [0, 2^(i+1)) of bit i
enum Edge { kBelowLow, kAboveLow, kBelowHigh, kAboveHigh, kEdges };
constexpr const char* kEdgeNames[kEdges] = {"below 2^i", "above 2^i", "below 2^(i+1)", "above 2^(i+1)"};

// Largest sample of a pulse of amplitude 1 started half a sample before one
double sampled_peak(double rise, double decay) {
  double peak = 0;
  for (int k = 0; k < 400; ++k) {
    const double age = 0.5 + k;
    peak = std::max(peak, std::exp(-age / decay) - std::exp(-age / rise));
  }
  return peak;
}

// Bits 7 to 10 stuck at 0 and at 1 on a lane at 0.45 * 2^i, where bit i is
// clear, under pulses whose peaks stand 24 LSB or 1/16 of 2^i below or above
// 2^i and 2^(i+1). With PU_THR at 40 LSB every pulse that crosses an edge must
// give a STUCK event; one that stays below 2^i is not changed by a bit stuck at
// 0, and is only shifted by one stuck at 1, which no span rule can see. These
// pulses have a single slow decay, so a small one can step up from within
// 20 LSB of the baseline and then hold within 20 LSB for eight samples more
// than 40 LSB up. That is a shelf, and such an event may be STUCK by the shelf
// alone whether or not a bit is stuck.
void stuck_edges(kp::Bench<Vdut>& bench) {
  constexpr int64_t kCycles = 26000;
  constexpr int64_t kSpacing = 1000;
  constexpr int64_t kFaultAt = 200;
  constexpr int64_t kFirstPulse = 2000;
  constexpr double kRise = 1.0;
  std::mt19937_64 rng(bench.random());
  int folds_by_step = 0;
  int shelves = 0;

  for (int bit = 7; bit <= 10; ++bit) {
    for (int value = 0; value <= 1; ++value) {
      const int weight = 1 << bit;
      const int level = weight * 45 / 100;
      const int margin = std::max(24, weight / 16);
      const int targets[kEdges] = {weight - margin, weight + margin, 2 * weight - margin, 2 * weight + margin};
      const double decay = 10 + static_cast<double>(rng() % 50);
      kp::StreamShape shape;
      shape.pulse_rate = 0;
      shape.noise = 3;
      shape.level = level;
      shape.rise_min = kRise;
      shape.rise_max = kRise;
      shape.decay_min = decay;
      shape.decay_max = decay;
      kp::Stream stream(shape, rng());

      std::vector<std::pair<int64_t, double>> pulses;
      std::vector<Edge> kinds;
      const double peak = sampled_peak(kRise, decay);
      for (int64_t at = kFirstPulse, n = 0; at < kCycles - kSpacing; at += kSpacing, ++n) {
        const Edge kind = static_cast<Edge>(n % kEdges);
        pulses.push_back({at, (targets[kind] - level) / peak});
        kinds.push_back(kind);
      }

      kp::ChannelConfig config = use_case_config(level);
      config.other[11] = 40u << kPuThrLsb;
      const StuckFault fault{bit, value != 0, {{kFaultAt, kCycles + 1}}};
      const std::vector<EventSeen> events = run_segment(bench, rng, config, stream, pulses, kCycles, fault);

      int seen[kEdges] = {};
      int stuck[kEdges] = {};
      int by_step[kEdges] = {};
      for (const EventSeen& event : events) {
        // A fold can hide a pulse's rise, so its event may arm on the jump back
        int kind = -1;
        for (size_t i = 0; i < pulses.size(); ++i) {
          if (pulses[i].first >= event.t - 40 && pulses[i].first <= event.t + 1) kind = kinds[i];
        }
        bench.check(kind >= 0, "bit %d at %d: event at sample %" PRId64 " with no pulse of its own", bit, value,
                    event.t);
        if (kind < 0) continue;
        ++seen[kind];
        stuck[kind] += event.stuck;
        by_step[kind] += event.want.by_step_only;
        if (kind != kBelowLow) {
          bench.check(event.stuck, "bit %d at %d: pulse %s at sample %" PRId64 " is not STUCK", bit, value,
                      kEdgeNames[kind], event.t);
        } else {
          const kp::SpanVerdict& want = event.want;
          const bool shelf = want.by_shelf && want.inside_count() == 1 && !want.by_whole && !want.by_hold;
          shelves += shelf;
          bench.check(!event.stuck || shelf, "bit %d at %d: pulse %s at sample %" PRId64 " is STUCK", bit,
                      value, kEdgeNames[kind], event.t);
        }
      }
      std::printf("bit %2d at %d, lane at %4d LSB:", bit, value, level);
      for (int kind = 0; kind < kEdges; ++kind) {
        std::printf(" %s %d/%d STUCK (%d by a step alone)%s", kEdgeNames[kind], stuck[kind], seen[kind],
                    by_step[kind], kind + 1 < kEdges ? "," : "\n");
        bench.check(seen[kind] >= 5, "bit %d at %d: only %d events %s", bit, value, seen[kind], kEdgeNames[kind]);
      }
      folds_by_step += by_step[kAboveLow] + by_step[kBelowHigh];
      bench.check(by_step[kAboveLow] + by_step[kBelowHigh] >= 5,
                  "bit %d at %d: only %d folded pulses caught by a step alone", bit, value,
                  by_step[kAboveLow] + by_step[kBelowHigh]);
    }
  }
  std::printf("folded pulses caught by a step alone %d, pulses below 2^i STUCK by a shelf alone %d\n",
              folds_by_step, shelves);
}

// Poisson arrivals at one in 500 samples, half of them small
std::vector<std::pair<int64_t, double>> mixed_pulses(std::mt19937_64& rng, int64_t cycles) {
  std::vector<std::pair<int64_t, double>> pulses;
  std::exponential_distribution<double> gap(1.0 / 500);
  for (double at = 300 + gap(rng); at < cycles - 400; at += gap(rng)) {
    const bool small = (rng() & 1) != 0;
    const double amplitude = small ? 60 + static_cast<double>(rng() % 141) : 1000 + static_cast<double>(rng() % 2001);
    pulses.push_back({static_cast<int64_t>(at), amplitude});
  }
  return pulses;
}

kp::Stream lane_stream(std::mt19937_64& rng, int level, double noise) {
  kp::StreamShape shape;
  shape.pulse_rate = 0;
  shape.noise = noise;
  shape.level = level;
  shape.decay_min = 20;
  shape.decay_max = 120;
  return kp::Stream(shape, rng());
}

kp::ChannelConfig hold_config(int level, int noise_bits) {
  kp::ChannelConfig config = use_case_config(level);
  config.other[11] = 40u << kPuThrLsb;
  config.other[kFaultWord] = static_cast<uint32_t>(noise_bits) << kNoiseBitsLsb;
  return config;
}

bool harmed(const EventSeen& event) { return event.altered > 0 && event.altered < event.valid; }

// A bit that sticks for 500 to 3,000 samples and comes free for as long, from
// sample 2,000 on, under pulses of 60 to 200 and 1,000 to 3,000 LSB at 1 Mcps,
// with PU_THR at 40 LSB and NOISE_BITS at 3. An event is harmed when the bit
// changed some but not all valid samples of its span. On bit 2 every harmed
// event must be STUCK. Bits 5, 7 and 12 are run for the record: the hold window
// does not judge them, and a harmed event that no span rule sees is counted.
// On clean lanes at 3 and 2 LSB of noise with NOISE_BITS at 3, and at 1.5 LSB
// with NOISE_BITS at 2, the hold window must flag no event.
void stuck_loose(kp::Bench<Vdut>& bench) {
  constexpr int64_t kFaultCycles = 80000;
  constexpr int64_t kCleanCycles = 500000;
  constexpr int64_t kFaultFrom = 2000;
  constexpr int kNoFault = -1;
  struct LooseCase {
    int bit;
    bool value;
    int level;
    double noise;
    int noise_bits;
  };
  const LooseCase cases[] = {{2, false, 100, 3, 3},        {2, true, 107, 3, 3},         {2, false, 121, 3, 3},
                             {5, false, 114, 3, 3},        {7, false, 128, 3, 3},        {12, true, 177, 3, 3},
                             {kNoFault, false, 135, 3, 3}, {kNoFault, false, 142, 2, 3}, {kNoFault, false, 149, 1.5, 2}};
  std::mt19937_64 rng(bench.random());
  int straddled = 0;

  for (const LooseCase& loose : cases) {
    const bool faulty = loose.bit != kNoFault;
    const int64_t cycles = faulty ? kFaultCycles : kCleanCycles;
    kp::Stream stream = lane_stream(rng, loose.level, loose.noise);
    const std::vector<std::pair<int64_t, double>> pulses = mixed_pulses(rng, cycles);
    StuckFault fault{faulty ? loose.bit : 0, loose.value, {}};
    std::vector<int64_t> edges;
    for (int64_t at = kFaultFrom; faulty && at < cycles;) {
      const int64_t last = at + 499 + static_cast<int64_t>(rng() % 2501);
      fault.stretches.push_back({at, last});
      edges.push_back(at);
      edges.push_back(last + 1);
      at = last + 501 + static_cast<int64_t>(rng() % 2501);
    }

    const std::vector<EventSeen> events =
        run_segment(bench, rng, hold_config(loose.level, loose.noise_bits), stream, pulses, cycles, fault);

    int harmed_count = 0, stuck = 0, by_span = 0, unharmed = 0, unharmed_stuck = 0, unharmed_hold = 0;
    int unharmed_three = 0;
    int unharmed_whole = 0;
    AloneTally clean_rules;
    for (const EventSeen& event : events) {
      if (harmed(event)) {
        ++harmed_count;
        stuck += event.stuck;
        by_span += event.want.by_span;
        const int64_t first = event.t + kSpanFirst;
        const int64_t last = event.t + kSpanLast;
        for (int64_t edge : edges) straddled += edge > first && edge <= last;
        if (loose.bit <= 2) {
          bench.check(event.stuck, "bit %d at %d: harmed event at sample %" PRId64 " is not STUCK", loose.bit,
                      loose.value, event.t);
        }
      } else if (event.altered == 0) {
        ++unharmed;
        unharmed_stuck += event.stuck;
        unharmed_hold += event.want.by_hold;
        unharmed_three += event.hold_three;
        unharmed_whole += event.want.by_whole;
        clean_rules.add(event.want);
        if (!faulty) {
          bench.check(!event.want.by_hold, "clean lane: event at sample %" PRId64 " is STUCK by the hold window",
                      event.t);
        }
      }
    }
    if (faulty) {
      std::printf("bit %2d at %d, lane at %d LSB: %d harmed, %d STUCK (%d without the hold window); %d unharmed, %d"
                  " STUCK\n",
                  loose.bit, loose.value, loose.level, harmed_count, stuck, by_span, unharmed, unharmed_stuck);
      bench.check(harmed_count >= 20, "bit %d at %d: only %d harmed events", loose.bit, loose.value, harmed_count);
    } else {
      std::printf("clean lane at %d LSB, %.1f LSB noise, NOISE_BITS %d: %d events, %d STUCK (%d by the hold window);"
                  " NOISE_BITS 3 would flag %d\n",
                  loose.level, loose.noise, loose.noise_bits, unharmed, unharmed_stuck, unharmed_hold, unharmed_three);
      std::printf("  STUCK by the whole span %d; inside the span: %s\n", unharmed_whole, clean_rules.met().c_str());
      bench.check(unharmed >= 500, "clean lane at %.1f LSB noise: only %d events", loose.noise, unharmed);
    }
  }
  std::printf("harmed events with the bit sticking or coming free inside the span: %d\n", straddled);
  bench.check(straddled >= 50, "only %d harmed events with an edge inside the span", straddled);
}

// Bit 2 stuck at 0 and at 1 on lanes just below and just above an edge of the
// bit (99 and 100, 103 and 104 LSB), under a pulse of 300 to 3,000 LSB every
// 1,000 samples. For each pulse the bit either sticks at an offset from it and
// stays stuck for 400 samples, or comes free there after 400 stuck samples. The
// offsets sweep the first and last samples of the span and the last index a
// hold window may end on. Every harmed event must be STUCK, and the run checks
// that each edge was met exactly.
void stuck_hold_edges(kp::Bench<Vdut>& bench) {
  constexpr int64_t kSpacing = 1000;
  constexpr int64_t kFirstPulse = 2000;
  constexpr int kPulses = 60;
  constexpr int64_t kCycles = kFirstPulse + kPulses * kSpacing + 500;
  constexpr int64_t kStretch = 400;
  // The trigger comes about 4 samples after the start of the pulse
  const int offsets[] = {-6,  -5,  -4,  -3,  -2,  -1,  0,   1,   2,   200, 201, 202, 203, 204,
                         205, 206, 207, 208, 231, 232, 233, 234, 235, 236, 237, 238, 239};
  constexpr int kOffsets = sizeof(offsets) / sizeof(offsets[0]);
  const int levels[] = {99, 100, 103, 104};
  std::mt19937_64 rng(bench.random());

  // Events met with the edge exactly at the first or last sample of the span,
  // or one past it, by mode (0 sticks, 1 comes free)
  int at_first[2][2] = {};
  int at_last[2][2] = {};
  int unharmed_stuck = 0;
  int harmed_late = 0;

  for (int value = 0; value <= 1; ++value) {
    for (int level : levels) {
      kp::Stream stream = lane_stream(rng, level, 3);
      std::vector<std::pair<int64_t, double>> pulses;
      StuckFault fault{2, value != 0, {}};
      std::vector<std::pair<int64_t, int>> edges;
      for (int k = 0; k < kPulses; ++k) {
        const int64_t at = kFirstPulse + k * kSpacing;
        pulses.push_back({at, 300 + static_cast<double>(rng() % 2701)});
        const int mode = k % 2;
        const int64_t edge = at + offsets[(k / 2) % kOffsets];
        fault.stretches.push_back(mode == 0 ? std::make_pair(edge, edge + kStretch - 1)
                                            : std::make_pair(edge - kStretch, edge - 1));
        edges.push_back({edge, mode});
      }

      const std::vector<EventSeen> events =
          run_segment(bench, rng, hold_config(level, 3), stream, pulses, kCycles, fault);
      for (const EventSeen& event : events) {
        for (const auto& edge : edges) {
          const int64_t offset = edge.first - event.t;
          if (offset == kSpanFirst || offset == kSpanFirst + 1) ++at_first[edge.second][offset - kSpanFirst];
          if (offset == kSpanLast || offset == kSpanLast + 1) ++at_last[edge.second][offset - kSpanLast];
        }
        if (event.altered == 0 && event.stuck) ++unharmed_stuck;
        if (!harmed(event)) continue;
        bench.check(event.stuck, "bit 2 at %d, lane at %d LSB: harmed event at sample %" PRId64 " is not STUCK",
                    value, level, event.t);
        for (const auto& edge : edges) {
          if (edge.second == 0 && edge.first - event.t > kSpanLast - 3 && edge.first - event.t <= kSpanLast) {
            ++harmed_late;
          }
        }
      }
    }
  }

  std::printf("edge at the span's first sample: sticks %d, comes free %d; one after it: sticks %d, comes free %d\n",
              at_first[0][0], at_first[1][0], at_first[0][1], at_first[1][1]);
  std::printf("edge at the span's last sample: sticks %d, comes free %d; one after it: sticks %d, comes free %d\n",
              at_last[0][0], at_last[1][0], at_last[0][1], at_last[1][1]);
  std::printf("STUCK events with no changed sample %d, harmed events that stick in the last 3 samples %d\n",
              unharmed_stuck, harmed_late);
  for (int mode = 0; mode < 2; ++mode) {
    for (int past = 0; past < 2; ++past) {
      bench.check(at_first[mode][past] >= 2 && at_last[mode][past] >= 2,
                  "mode %d: too few edges at the span's ends (%d first, %d last, %d past them)", mode,
                  at_first[mode][past], at_last[mode][past], past);
    }
  }
  bench.check(unharmed_stuck >= 2 && harmed_late >= 2,
              "too few window corners: %d STUCK with no changed sample, %d harmed in the last 3 samples",
              unharmed_stuck, harmed_late);
}

// Directed lanes for the rules that look at flats, the sawtooth's rise first
// and the concave fall. The lane sits at 256 LSB and is exactly flat outside
// the events, so the baseline is exactly 256 LSB. Around each event a small
// dither crosses 255 and 256, which moves every bit up to bit 8 and keeps the
// rules over the whole span quiet. Every event arms on a one-sample rise at
// t - 3, and the CFD then triggers at t.
constexpr int kLaneLevel = 256;
constexpr int kDirectedPuThr = 40;
constexpr int64_t kDirectedFirst = 4000;
constexpr int64_t kDirectedSpacing = 1000;
constexpr int kDither[16] = {0, -1, 1, -2, 2, -3, 3, -4, 4, -1, 1, 0, -2, 2, -3, 3};

// Samples of one event, written as offsets from t and from the lane level
class DirectedLane {
 public:
  DirectedLane(std::vector<kp::Sample>& samples, int64_t t) : samples_(samples), t_(t) {}

  void set(int offset, int value) {
    kp::Sample& sample = at(offset);
    sample.x = kLaneLevel + value;
    sample.valid = true;
  }
  void set(int from, int to, int value) {
    for (int offset = from; offset <= to; ++offset) set(offset, value);
  }
  void lift(int offset, int by) { at(offset).x += by; }
  void drop(int offset) { at(offset).valid = false; }
  void clip(int offset) { at(offset).overrange = true; }

  // A pulse that rises in one sample at offset and falls by a fixed step to
  // the lane, where the dither takes over
  void pulse(int offset, int height, int fall) {
    for (int value = height; value > 4; value -= fall) set(offset++, value);
  }

 private:
  kp::Sample& at(int offset) { return samples_[static_cast<size_t>(t_ + offset)]; }

  std::vector<kp::Sample>& samples_;
  int64_t t_;
};

struct DirectedCase {
  const char* name;
  bool kp::SpanVerdict::*rule;
  bool stuck;
  std::function<void(DirectedLane&)> build;
};

// Runs the cases with one set, one event each, and returns how many events
// the design judged otherwise than the construction. The construction itself
// is checked against the reference: a case that is STUCK must be so by its
// rule alone, and one that is not must meet no rule at all.
int run_directed(kp::Bench<Vdut>& bench, std::mt19937_64& rng, const kp::ChannelConfig& config,
                 const std::vector<DirectedCase>& cases, const char* setting, AloneTally* tally) {
  const int64_t cycles = kDirectedFirst + static_cast<int64_t>(cases.size()) * kDirectedSpacing;
  std::vector<kp::Sample> samples(static_cast<size_t>(cycles) + 1, kp::Sample{kLaneLevel, true, false});
  for (size_t index = 0; index < cases.size(); ++index) {
    const int64_t t = kDirectedFirst + static_cast<int64_t>(index) * kDirectedSpacing;
    for (int64_t k = t - 16; k <= t + 230; ++k) samples[static_cast<size_t>(k)].x += kDither[k & 15];
    DirectedLane lane(samples, t);
    cases[index].build(lane);
  }
  std::vector<int> clean;
  for (const kp::Sample& sample : samples) clean.push_back(sample.x);

  const std::vector<EventSeen> events = run_samples(bench, rng, config, samples, clean);
  int differ = 0;
  for (size_t index = 0; index < cases.size(); ++index) {
    const DirectedCase& directed = cases[index];
    const int64_t t = kDirectedFirst + static_cast<int64_t>(index) * kDirectedSpacing;
    const auto event = std::find_if(events.begin(), events.end(), [&](const EventSeen& seen) { return seen.t == t; });
    bench.check(event != events.end(), "%s, %s: no trigger at sample %" PRId64, setting, directed.name, t);
    if (event == events.end()) continue;

    const kp::SpanVerdict& want = event->want;
    if (tally != nullptr) tally->add(want);
    bench.check(event->baseline == 64 * kLaneLevel, "%s, %s: baseline %d at the trigger", setting, directed.name,
                event->baseline);
    const bool alone = want.*directed.rule && want.inside_count() == 1 && !want.by_whole && !want.by_hold;
    const bool none = !want.stuck;
    bench.check(directed.stuck ? alone : none, "%s, %s: the reference gives %s", setting, directed.name,
                rules_named(want).c_str());
    differ += event->stuck != directed.stuck;
    std::printf("%s, %-48s expected %s (reference: %s), seen %s%s\n", setting, directed.name,
                directed.stuck ? "STUCK" : "clear", rules_named(want).c_str(), event->stuck ? "STUCK" : "clear",
                event->stuck != directed.stuck ? "  <- differs" : "");
  }
  return differ;
}

kp::ChannelConfig directed_config(int pu_thr, int span_first) {
  kp::ChannelConfig config = use_case_config(kLaneLevel);
  config.other[11] = static_cast<uint32_t>(pu_thr) << kPuThrLsb;
  config.gate_start[0] = span_first;
  config.gate_start[1] = span_first;
  return config;
}

// A span from t + first on, with the short gate off and the tail gates
// starting no earlier
kp::ChannelConfig late_config(int first) {
  kp::ChannelConfig config = directed_config(kDirectedPuThr, first);
  config.gate_start[1] = 0;
  config.gate_end[1] = -1;
  for (int window = 2; window <= 4; ++window) config.gate_start[window] = std::max(config.gate_start[window], first);
  return config;
}

// A shelf 45 LSB high from t - 3 that ramps back down after t + 11, with
// one sample at another height
std::function<void(DirectedLane&)> shelf(int at, int value) {
  return [=](DirectedLane& lane) {
    lane.set(-3, 11, 45);
    lane.set(at, value);
    lane.set(12, 33);
    lane.set(13, 21);
    lane.set(14, 9);
  };
}

void tail_pulse(DirectedLane& lane) { lane.pulse(-3, 400, 20); }

// Eight samples at before and four at after from t + at. The four after
// stand 20 LSB or more above the baseline, so the fall does not end on it.
// One sample 23 LSB lower leads in, which keeps the eight from being a
// shelf, and one 20 LSB lower leads out, so the steps around the fall are
// too uneven for an odd fall.
std::function<void(DirectedLane&)> fall_between(int at, int before, int after) {
  return [=](DirectedLane& lane) {
    tail_pulse(lane);
    lane.set(at - 9, before - 23);
    lane.set(at - 8, at - 1, before);
    lane.set(at, at + 3, after);
    lane.set(at + 4, after - 20);
  };
}

// Two rises of about 15 to top, a fall onto bottom at t + at and a last step
// down to 9
std::function<void(DirectedLane&)> fall_onto(int at, int top, int bottom) {
  return [=](DirectedLane& lane) {
    tail_pulse(lane);
    lane.set(at - 3, 15);
    lane.set(at - 2, 30);
    lane.set(at - 1, top);
    lane.set(at, bottom);
    lane.set(at + 1, 9);
  };
}

// Samples t - 8 to t - 5 before the pulse, between two at the baseline
std::function<void(DirectedLane&)> before_pulse(int first, int second, int third, int fourth) {
  return [=](DirectedLane& lane) {
    tail_pulse(lane);
    lane.set(-9, 0);
    lane.set(-8, first);
    lane.set(-7, second);
    lane.set(-6, third);
    lane.set(-5, fourth);
    lane.set(-4, 0);
  };
}

// The cases on both sides of each threshold, with PU_THR at 40 LSB
std::vector<DirectedCase> threshold_cases() {
  using V = kp::SpanVerdict;
  // A small pulse whose rounded top stays within 18 LSB for four samples and
  // then falls by 27 onto four flat samples
  auto rounded_top = [](DirectedLane& lane) {
    const int top[] = {66, 80, 84, 72, 45, 44, 42, 40, 34, 28, 22, 16, 10, 4};
    for (int k = 0; k < 14; ++k) lane.set(-3 + k, top[k]);
  };
  // Eight samples 45 LSB up from t + at, after a sample at step_from, and a
  // ramp back down
  auto late_shelf = [=](int at, int step_from) {
    return [=](DirectedLane& lane) {
      tail_pulse(lane);
      lane.set(at - 1, step_from);
      lane.set(at, at + 7, 45);
      lane.set(at + 8, 33);
      lane.set(at + 9, 21);
      lane.set(at + 10, 9);
    };
  };
  auto spike_between = [=](std::vector<int> middle) {
    return [=](DirectedLane& lane) {
      tail_pulse(lane);
      const int width = static_cast<int>(middle.size());
      lane.set(76, 79, 0);
      for (int m = 0; m < width; ++m) lane.set(80 + m, middle[static_cast<size_t>(m)]);
      lane.set(80 + width, 83 + width, 0);
    };
  };
  // The same with the last sample of the four before and of the four after
  // set apart
  auto spike_between_levels = [=](int before_last, std::vector<int> middle, int after_last) {
    return [=](DirectedLane& lane) {
      spike_between(middle)(lane);
      lane.set(79, before_last);
      lane.set(83 + static_cast<int>(middle.size()), after_last);
    };
  };
  // A straight fall of 15 a sample from a peak of 600 at t - 3, with one
  // sample lifted; top makes the peak two samples wide
  auto concave = [](int lifted, int by, int top) {
    return [=](DirectedLane& lane) {
      lane.set(-3, -3 + top - 1, 600);
      lane.pulse(-3 + top - 1, 600, 15);
      lane.lift(lifted, by);
    };
  };
  auto later_peak = [=](int height) {
    return [=](DirectedLane& lane) {
      concave(2, 24, 1)(lane);
      lane.pulse(22, height, 15);
    };
  };
  // The tail of a pulse with bit 5 held at 0 from t + 21 to t + 33, as a bit
  // stuck at 0 leaves it. The steps after the fall of 34 are uneven, so it is
  // no odd fall.
  auto rise_first = [](int before_rise) {
    return [=](DirectedLane& lane) {
      lane.pulse(-3, 428, 13);
      const int tail[] = {before_rise, 132, 158, 155, 152, 149, 146, 143, 140, 137, 134,
                          131,         128, 94,  70,  60,  50,  40,  30,  20,  10};
      for (int k = 0; k < 21; ++k) lane.set(20 + k, tail[k]);
    };
  };
  // A fall and a later rise inside 384 to 415, where bit 5 is 0, unless the
  // sample between them is 383
  auto fall_first = [](int between) {
    return [=](DirectedLane& lane) {
      lane.pulse(-3, 428, 13);
      const int tail[] = {157, 134, between, 130, 154, 149, 144, 139, 134, 129};
      for (int k = 0; k < 10; ++k) lane.set(20 + k, tail[k]);
      lane.pulse(30, 124, 14);
    };
  };
  // A rise of bit 6's size from level on the quiet lane, held in 256 to 319
  // and followed by a fall of that size. The way down passes 17, so that no
  // step falls onto the lane by more than 25 LSB, and its nine raised samples
  // are too many for a spike between flats.
  auto rise_near_baseline = [=](int level) {
    return [=](DirectedLane& lane) {
      tail_pulse(lane);
      lane.set(98, 24);
      lane.set(99, level);
      lane.set(100, 103, 60);
      lane.set(104, 24);
      lane.set(105, 34);
      lane.set(106, 17);
    };
  };
  // A one-sample knee after a peak of 800 at t - 3, then a straight fall of
  // 15 a sample from 400 at t - 1
  auto knee = [](int value) {
    return [=](DirectedLane& lane) {
      lane.set(-3, 800);
      lane.set(-2, value);
      lane.pulse(-1, 400, 15);
    };
  };
  // A sag of the quiet lane to depth below it at t + at, in steps of 9 or less
  auto sag = [=](int at, int depth) {
    return [=](DirectedLane& lane) {
      tail_pulse(lane);
      lane.set(at - 2, -9);
      lane.set(at - 1, -18);
      lane.set(at, -depth);
      lane.set(at + 1, -18);
      lane.set(at + 2, -9);
    };
  };
  // Eight samples at before from t + at - 8 and sixteen at after from t + at
  auto rise_between = [=](int at, int before, int after) {
    return [=](DirectedLane& lane) {
      tail_pulse(lane);
      lane.set(at - 8, at - 1, before);
      lane.set(at, at + 15, after);
    };
  };
  // A slope of 10 a sample from 240 at t + 40 down to the lane, sunk by drop
  // from t + 50 on
  auto odd_fall = [](int drop) {
    return [=](DirectedLane& lane) {
      tail_pulse(lane);
      for (int k = 0; 240 - 10 * k - (k >= 10 ? drop : 0) > 4; ++k) {
        lane.set(40 + k, 240 - 10 * k - (k >= 10 ? drop : 0));
      }
    };
  };

  return {
      {"fall of 26 between flats", &V::by_flat_fall, true, fall_between(60, 53, 27)},
      {"fall of 25 between flats", &V::by_flat_fall, false, fall_between(60, 53, 28)},
      {"fall after a group of range 19",
       &V::by_flat_fall, true,
       [=](DirectedLane& lane) {
         fall_between(60, 53, 25)(lane);
         lane.set(56, 72);
       }},
      {"fall after a group of range 20",
       &V::by_flat_fall, false,
       [=](DirectedLane& lane) {
         fall_between(60, 53, 25)(lane);
         lane.set(56, 73);
       }},
      {"fall after eight of range 19 from j - 8",
       &V::by_flat_fall, true,
       [=](DirectedLane& lane) {
         fall_between(60, 53, 25)(lane);
         lane.set(52, 34);
       }},
      {"fall after eight of range 20 from j - 8",
       &V::by_flat_fall, false,
       [=](DirectedLane& lane) {
         fall_between(60, 53, 25)(lane);
         lane.set(52, 33);
       }},
      {"fall with j - 9 off the flat",
       &V::by_flat_fall, true,
       [=](DirectedLane& lane) {
         fall_between(60, 53, 25)(lane);
         lane.set(51, 33);
       }},
      {"rounded top of four, then a fall of 27", &V::by_flat_fall, false, rounded_top},
      {"fall between flats ending at the span's end", &V::by_flat_fall, true, fall_between(196, 53, 27)},
      {"fall between flats ending past the span", &V::by_flat_fall, false, fall_between(197, 53, 27)},
      {"spike of 16 between flats", &V::by_flat_spike, true, spike_between({16})},
      {"spike of 15 between flats", &V::by_flat_spike, false, spike_between({15})},
      {"dip of 16 between flats", &V::by_flat_spike, true, spike_between({-16})},
      {"dip of 15 between flats", &V::by_flat_spike, false, spike_between({-15})},
      {"two-sample spike of 16 and 16", &V::by_flat_spike, true, spike_between({16, 16})},
      {"two-sample spike of 16 and 15", &V::by_flat_spike, false, spike_between({16, 15})},
      {"three-sample spike of 16", &V::by_flat_spike, true, spike_between({16, 16, 16})},
      {"three-sample spike of 16, 15 and 16", &V::by_flat_spike, false, spike_between({16, 15, 16})},
      {"eight-sample spike of 16", &V::by_flat_spike, true, spike_between(std::vector<int>(8, 16))},
      {"nine-sample spike of 16", &V::by_flat_spike, false, spike_between(std::vector<int>(9, 16))},
      {"three-sample dip of 16", &V::by_flat_spike, true, spike_between({-16, -16, -16})},
      {"three-sample dip of 16, 15 and 16", &V::by_flat_spike, false, spike_between({-16, -15, -16})},
      {"eight-sample dip of 16", &V::by_flat_spike, true, spike_between(std::vector<int>(8, -16))},
      {"nine-sample dip of 16", &V::by_flat_spike, false, spike_between(std::vector<int>(9, -16))},
      {"three-sample spike, the four after as high as before",
       &V::by_flat_spike, true, spike_between_levels(1, {17, 17, 17}, 1)},
      {"three-sample spike, the four after one higher",
       &V::by_flat_spike, false, spike_between_levels(0, {17, 17, 17}, 1)},
      {"two-sample spike, the four after one higher",
       &V::by_flat_spike, true, spike_between_levels(0, {17, 17}, 1)},
      {"three-sample dip, the four after one higher",
       &V::by_flat_spike, true, spike_between_levels(0, {-17, -17, -17}, 1)},
      {"spike of 16 with an invalid sample after it",
       &V::by_flat_spike, false,
       [=](DirectedLane& lane) {
         spike_between({16})(lane);
         lane.drop(82);
       }},
      {"spike of 16 with an over-range sample before it",
       &V::by_flat_spike, false,
       [=](DirectedLane& lane) {
         spike_between({16})(lane);
         lane.clip(77);
       }},
      {"offset start of 41 over four samples", &V::by_offset, true, before_pulse(11, 10, 10, 10)},
      {"offset start of 40 over four samples", &V::by_offset, false, before_pulse(10, 10, 10, 10)},
      {"offset start of -41 over four samples", &V::by_offset, true, before_pulse(-11, -10, -10, -10)},
      {"offset start of -40 over four samples", &V::by_offset, false, before_pulse(-10, -10, -10, -10)},
      {"offset start of range 19", &V::by_offset, true, before_pulse(19, 0, 11, 11)},
      {"offset start of range 20", &V::by_offset, false, before_pulse(20, 0, 11, 11)},
      {"shelf with 41 as its eighth sample", &V::by_shelf, true, shelf(4, 41)},
      {"shelf with 40 as its eighth sample", &V::by_shelf, false, shelf(4, 40)},
      {"shelf with 40 as its fourth sample", &V::by_shelf, false, shelf(0, 40)},
      {"shelf with an invalid eighth sample",
       &V::by_shelf, false,
       [=](DirectedLane& lane) {
         shelf(4, 45)(lane);
         lane.drop(4);
       }},
      {"shelf with an over-range sample",
       &V::by_shelf, false,
       [=](DirectedLane& lane) {
         shelf(4, 45)(lane);
         lane.clip(3);
       }},
      {"shelf at t + 30", &V::by_shelf, true, late_shelf(30, 10)},
      {"shelf stepping up from 19", &V::by_shelf, true, late_shelf(30, 19)},
      {"shelf stepping up from 20", &V::by_shelf, false, late_shelf(30, 20)},
      {"shelf of range 19",
       &V::by_shelf, true,
       [=](DirectedLane& lane) {
         late_shelf(30, 10)(lane);
         lane.set(37, 64);
       }},
      {"shelf of range 20",
       &V::by_shelf, false,
       [=](DirectedLane& lane) {
         late_shelf(30, 10)(lane);
         lane.set(37, 65);
       }},
      {"shelf ending at the span's end", &V::by_shelf, true, late_shelf(192, 10)},
      {"shelf ending past the span", &V::by_shelf, false, late_shelf(193, 10)},
      {"concavity at p + 2", &V::by_concave, false, concave(-1, 29, 1)},
      {"concavity of -42 at p + 3", &V::by_concave, true, concave(0, 21, 1)},
      {"concavity of -40 at p + 3", &V::by_concave, false, concave(0, 20, 1)},
      {"concavity of -42 at p + 18", &V::by_concave, true, concave(15, 21, 1)},
      {"concavity at p + 19", &V::by_concave, false, concave(16, 30, 1)},
      {"concavity 3 after the first of two equal peaks", &V::by_concave, true, concave(0, 21, 2)},
      {"concavity 19 after the first of two equal peaks", &V::by_concave, false, concave(16, 30, 2)},
      {"concavity before a larger later peak", &V::by_concave, false, later_peak(700)},
      {"concavity before a smaller later peak", &V::by_concave, true, later_peak(500)},
      {"fall first with bit 5 held", &V::by_saw, true, fall_first(132)},
      {"fall first with bit 5 set between", &V::by_saw, false, fall_first(127)},
      {"rise first after a turn back", &V::by_saw, true, rise_first(138)},
      {"rise first without a turn back", &V::by_saw, false, rise_first(132)},
      {"rise first from 21 above the baseline", &V::by_saw, true, rise_near_baseline(21)},
      {"rise first from 20 above the baseline", &V::by_saw, false, rise_near_baseline(20)},
      {"sunk sample of 27 at p + 3", &V::by_kink, true, concave(0, -27, 1)},
      {"sunk sample of 26 at p + 3", &V::by_kink, false, concave(0, -26, 1)},
      {"sunk sample of 27 at p + 2", &V::by_kink, false, concave(-1, -27, 1)},
      {"sunk sample of 27 at p + 18", &V::by_kink, true, concave(15, -27, 1)},
      {"sunk sample of 27 at p + 19", &V::by_kink, false, concave(16, -27, 1)},
      {"sunk sample 18 after the first of two equal peaks", &V::by_kink, true, concave(15, -27, 2)},
      {"sunk sample 19 after the first of two equal peaks", &V::by_kink, false, concave(16, -27, 2)},
      {"sunk sample of 27 at p + 3, p + 5 over range",
       &V::by_kink, false,
       [=](DirectedLane& lane) {
         concave(0, -27, 1)(lane);
         lane.clip(2);
       }},
      {"knee giving a kink of 161 at p + 3", &V::by_kink, true, knee(576)},
      {"knee giving a kink of 160 at p + 3", &V::by_kink, false, knee(575)},
      {"sag to 26 below the baseline", &V::by_below, true, sag(81, 26)},
      {"sag to 25 below the baseline", &V::by_below, false, sag(81, 25)},
      {"sag to 26 below on an over-range sample",
       &V::by_below, false,
       [=](DirectedLane& lane) {
         sag(81, 26)(lane);
         lane.clip(81);
       }},
      {"sag to 26 below at the span's last sample", &V::by_below, true, sag(199, 26)},
      {"sag to 26 below past the span", &V::by_below, false, sag(200, 26)},
      {"fall of 26 onto 19 above the baseline", &V::by_baseline_fall, true, fall_onto(83, 45, 19)},
      {"fall of 25 onto 19 above the baseline", &V::by_baseline_fall, false, fall_onto(83, 44, 19)},
      {"fall of 26 onto 20 above the baseline", &V::by_baseline_fall, false, fall_onto(83, 46, 20)},
      {"fall of 26 onto the baseline, the top invalid",
       &V::by_baseline_fall, false,
       [=](DirectedLane& lane) {
         fall_onto(83, 45, 19)(lane);
         lane.drop(82);
       }},
      {"rise of 26 between flats", &V::by_flat_rise, true, rise_between(60, -13, 13)},
      {"rise of 25 between flats", &V::by_flat_rise, false, rise_between(60, -13, 12)},
      {"rise onto sixteen of range 19",
       &V::by_flat_rise, true,
       [=](DirectedLane& lane) {
         rise_between(60, -13, 13)(lane);
         lane.set(75, -6);
       }},
      {"rise onto sixteen of range 20",
       &V::by_flat_rise, false,
       [=](DirectedLane& lane) {
         rise_between(60, -13, 13)(lane);
         lane.set(75, -7);
       }},
      {"rise from eight of range 20 from j - 8",
       &V::by_flat_rise, false,
       [=](DirectedLane& lane) {
         rise_between(60, -13, 13)(lane);
         lane.set(52, 7);
       }},
      {"rise between flats ending at the span's end", &V::by_flat_rise, true, rise_between(184, -13, 13)},
      {"rise between flats ending past the span", &V::by_flat_rise, false, rise_between(185, -13, 13)},
      {"odd fall of 36 on a slope of 10", &V::by_odd_fall, true, odd_fall(26)},
      {"odd fall of 35 on a slope of 10", &V::by_odd_fall, false, odd_fall(25)},
      {"odd fall of 38 beside a step of 29",
       &V::by_odd_fall, true,
       [=](DirectedLane& lane) {
         odd_fall(28)(lane);
         lane.lift(54, -19);
       }},
      {"odd fall of 38 beside a step of 30",
       &V::by_odd_fall, false,
       [=](DirectedLane& lane) {
         odd_fall(28)(lane);
         lane.lift(54, -20);
       }},
      {"odd fall with j - 6 invalid",
       &V::by_odd_fall, true,
       [=](DirectedLane& lane) {
         odd_fall(26)(lane);
         lane.drop(44);
       }},
      {"odd fall with j - 5 invalid",
       &V::by_odd_fall, false,
       [=](DirectedLane& lane) {
         odd_fall(26)(lane);
         lane.drop(45);
       }},
      {"odd fall with j + 4 over range",
       &V::by_odd_fall, false,
       [=](DirectedLane& lane) {
         odd_fall(26)(lane);
         lane.clip(54);
       }},
      {"offset of 31 over the three before the pulse", &V::by_offset_before, true, before_pulse(0, 10, 10, 11)},
      {"offset of 30 over the three before the pulse", &V::by_offset_before, false, before_pulse(0, 10, 10, 10)},
      {"offset of -31 over the three before the pulse", &V::by_offset_before, true, before_pulse(0, -10, -10, -11)},
      {"offset of -30 over the three before the pulse", &V::by_offset_before, false, before_pulse(0, -10, -10, -10)},
      {"three before the pulse of range 19", &V::by_offset_before, true, before_pulse(0, 2, 15, 21)},
      {"three before the pulse of range 20", &V::by_offset_before, false, before_pulse(0, 1, 15, 21)},
      {"three before the pulse, t - 5 invalid",
       &V::by_offset_before, false,
       [=](DirectedLane& lane) {
         before_pulse(0, 10, 10, 11)(lane);
         lane.drop(-5);
       }},
  };
}

// Three worked cases of the rules after the concave fall, moved onto the
// directed lane: each sample keeps its height above the baseline of its own
// lane
std::vector<DirectedCase> example_cases() {
  using V = kp::SpanVerdict;
  // Bit 7 stuck at 0 on a lane at 142 LSB sinks the span's first three
  // samples to 14, 13 and 15 before a gamma pulse
  auto sunk_start = [](DirectedLane& lane) {
    tail_pulse(lane);
    lane.set(-8, 14 - 142);
    lane.set(-7, 13 - 142);
    lane.set(-6, 15 - 142);
  };
  // Bit 5 stuck at 1 under a neutron's tail on a lane at 151 LSB lifts four
  // samples from t + 87 between two flat fours
  auto lifted_four = [](DirectedLane& lane) {
    tail_pulse(lane);
    for (int k = 15; k <= 82; ++k) lane.set(k, 59 - (k - 15) * 11 / 67);
    const int read[] = {198, 204, 192, 196, 230, 228, 224, 227, 190, 185, 187, 181};
    for (int k = 0; k < 12; ++k) lane.set(83 + k, read[k] - 151);
    for (int k = 95; 30 - 2 * (k - 94) > 0; ++k) lane.set(k, 30 - 2 * (k - 94));
  };
  // Bit 5 stuck at 1 on a lane at 120 LSB under a gamma pulse that peaks at
  // t - 1, with 701, 616, 510, 486 and 436 LSB from t + 2; the tail after
  // t + 6, where the bit is free, falls by 15% a sample
  auto kinked_fall = [](DirectedLane& lane) {
    const int read[] = {300, 860, 942, 769, 682, 701 - 120, 616 - 120, 510 - 120, 486 - 120, 436 - 120};
    for (int k = 0; k < 10; ++k) lane.set(-3 + k, read[k]);
    double level = 404 - 120;
    for (int k = 7; level * 0.85 > 4.5; ++k) {
      level *= 0.85;
      lane.set(k, static_cast<int>(std::lround(level)));
    }
  };
  return {
      {"first three samples at 14, 13 and 15 on a lane at 142", &V::by_below, true, sunk_start},
      {"230, 228, 224 and 227 between flat fours in a neutron's tail", &V::by_flat_spike, true, lifted_four},
      {"fourth difference of -211 at t + 4", &V::by_kink, true, kinked_fall},
  };
}

// Directed cases and the examples with PU_THR at 40 LSB, the same STUCK cases
// with PU_THR at 0, the offset start, the shelf and the offset before the
// pulse on spans that begin at t - 6 to t - 3, and the falls between flats
// and to the baseline on spans that begin at t + 19 and t + 20
void stuck_directed(kp::Bench<Vdut>& bench, std::mt19937_64& rng, AloneTally* tally) {
  using V = kp::SpanVerdict;
  std::vector<DirectedCase> cases = threshold_cases();
  for (const DirectedCase& example : example_cases()) cases.push_back(example);
  int differ = run_directed(bench, rng, directed_config(kDirectedPuThr, kSpanFirst), cases, "PU_THR 40", tally);

  std::vector<DirectedCase> off;
  for (const DirectedCase& directed : cases) {
    if (directed.stuck) off.push_back({directed.name, directed.rule, false, directed.build});
  }
  differ += run_directed(bench, rng, directed_config(0, kSpanFirst), off, "PU_THR 0", tally);

  auto single = [](int before, int value) {
    return [=](DirectedLane& lane) {
      lane.pulse(-3, 400, 20);
      lane.set(-8, -6, before);
      lane.set(-5, value);
    };
  };
  const std::vector<DirectedCase> from_five = {
      {"offset start of 11 over one sample", &V::by_offset, true, single(30, 11)},
      {"offset start of 10 over one sample", &V::by_offset, false, single(30, 10)},
  };
  differ += run_directed(bench, rng, directed_config(kDirectedPuThr, -5), from_five, "span from t - 5", tally);
  const std::vector<DirectedCase> from_four = {
      {"offset start before the span", &V::by_offset, false, single(20, 20)},
      {"shelf from the span's first sample", &V::by_shelf, true, shelf(4, 45)},
  };
  differ += run_directed(bench, rng, directed_config(kDirectedPuThr, -4), from_four, "span from t - 4", tally);
  const std::vector<DirectedCase> from_three = {
      {"shelf stepping up from before the span", &V::by_shelf, false, shelf(4, 45)},
  };
  differ += run_directed(bench, rng, directed_config(kDirectedPuThr, -3), from_three, "span from t - 3", tally);

  const std::vector<DirectedCase> from_six = {
      {"offset before the pulse with t - 7 before the span", &V::by_offset_before, false,
       before_pulse(0, 11, 10, 10)},
  };
  differ += run_directed(bench, rng, directed_config(kDirectedPuThr, -6), from_six, "span from t - 6", tally);

  // The fall between flats and the fall to the baseline against the start of
  // a late span
  const std::vector<DirectedCase> from_nineteen = {
      {"fall to the baseline from the span's first sample", &V::by_baseline_fall, true, fall_onto(20, 45, 19)},
  };
  differ += run_directed(bench, rng, late_config(19), from_nineteen, "span from t + 19", tally);
  const std::vector<DirectedCase> from_twenty = {
      {"fall with j - 8 at the span's first sample", &V::by_flat_fall, true, fall_between(28, 53, 27)},
      {"fall with j - 8 before the span", &V::by_flat_fall, false, fall_between(27, 53, 27)},
      {"fall to the baseline from before the span", &V::by_baseline_fall, false, fall_onto(20, 45, 19)},
  };
  differ += run_directed(bench, rng, late_config(20), from_twenty, "span from t + 20", tally);
  std::printf("directed events judged otherwise than built: %d\n", differ);
}

// Bits 5 to 12 stuck at 0 and at 1 under a pulse every 1,000 samples on lanes
// at the use-case levels, with PU_THR at 40 LSB. Bits 5 and 6 sit on lanes a
// few LSB from an edge of the bit, where the noise crosses it. For each pulse the bit sticks
// at an offset from it and stays stuck, comes free there after 300 stuck
// samples, or sticks there and comes free 20 to 150 samples later. The offsets
// sweep the span. The pulses take both use-case shapes at 60 to 3,000 LSB.
// Two more runs force bit 5 for a single sample, at 1 on a lane at 150 LSB
// and at 0 on one at 180 LSB, which gives a lone spike of 32 LSB, and two
// force it on lanes in the middle of a block (176 LSB at 0, 144 LSB at 1),
// where it moves the quiet tail by 32 LSB between flats. The directed cases
// run first. Every event must match the reference, and each rule for a bit
// that moved inside the span must decide some events of the directed and
// random runs on its own. A last run without a fault must give no STUCK event
// at all.
void stuck_inside(kp::Bench<Vdut>& bench) {
  constexpr int64_t kSpacing = 1000;
  constexpr int64_t kFirstPulse = 2000;
  constexpr int kPulses = 96;
  constexpr int kCleanPulses = 400;
  constexpr int64_t kStretch = 300;
  const int offsets[] = {-12, -8, -6, -3, 0, 2, 4, 8, 15, 30, 60, 100, 140, 180, 195, 200, 203};
  constexpr int kOffsets = sizeof(offsets) / sizeof(offsets[0]);
  const double amplitudes[] = {60, 90, 150, 250, 400, 700, 1200, 2000, 3000};
  constexpr int kAmplitudes = sizeof(amplitudes) / sizeof(amplitudes[0]);
  std::mt19937_64 rng(bench.random());
  std::mt19937_64 directed_rng(bench.random());
  AloneTally alone;
  stuck_directed(bench, directed_rng, &alone);
  const int directed_errors = bench.errors();
  int harmed_count = 0, stuck = 0, unflagged = 0;

  auto shaped_pulses = [&](int count, int64_t spacing, std::vector<std::pair<int64_t, double>>& pulses,
                           std::vector<bool>& neutron) {
    for (int k = 0; k < count; ++k) {
      pulses.push_back({kFirstPulse + k * spacing, amplitudes[rng() % kAmplitudes]});
      neutron.push_back((rng() & 1) != 0);
    }
  };

  // Past bit 12 the loop runs bit 5 again, for one sample at a time and then
  // on lanes in the middle of a block of the bit
  constexpr int kSpikeRuns = 2;
  constexpr int kMiddleRuns = 2;
  for (int bit = 5; bit <= 12 + kSpikeRuns + kMiddleRuns; ++bit) {
    for (int value = 0; value <= 1; ++value) {
      const bool spikes = bit > 12 && bit <= 12 + kSpikeRuns;
      const bool middle = bit > 12 + kSpikeRuns;
      if (spikes && value != bit - 13) continue;
      if (middle && value != bit - 15) continue;
      const int weight = 1 << std::min(bit, 12);
      const int edge_level = 2 * weight * (1 + 127 / (2 * weight)) + weight + (value != 0 ? 2 : -3);
      int level = bit <= 6 ? edge_level : 100 + static_cast<int>(rng() % 106);
      if (spikes) level = value != 0 ? 150 : 180;
      if (middle) level = value != 0 ? 144 : 176;
      kp::Stream stream = lane_stream(rng, level, 3);
      std::vector<std::pair<int64_t, double>> pulses;
      std::vector<bool> neutron;
      shaped_pulses(kPulses, kSpacing, pulses, neutron);
      StuckFault fault{bit > 12 ? 5 : bit, value != 0, {}};
      for (int k = 0; k < kPulses; ++k) {
        const int64_t edge = pulses[static_cast<size_t>(k)].first + offsets[(k / 3) % kOffsets];
        const int mode = spikes ? 3 : k % 3;
        if (mode == 3) fault.stretches.push_back({edge, edge});
        if (mode == 0) fault.stretches.push_back({edge, edge + kStretch - 1});
        if (mode == 1) fault.stretches.push_back({edge - kStretch, edge - 1});
        if (mode == 2) fault.stretches.push_back({edge, edge + 19 + static_cast<int64_t>(rng() % 131)});
      }

      const int64_t cycles = kFirstPulse + kPulses * kSpacing + 500;
      const std::vector<EventSeen> events =
          run_segment(bench, rng, hold_config(level, 3), stream, pulses, cycles, fault, &neutron);
      int seen_harmed = 0, seen_stuck = 0;
      for (const EventSeen& event : events) {
        alone.add(event.want);
        if (!harmed(event)) continue;
        ++seen_harmed;
        seen_stuck += event.stuck;
      }
      harmed_count += seen_harmed;
      stuck += seen_stuck;
      unflagged += seen_harmed - seen_stuck;
      std::printf("bit %2d at %d%s, lane at %3d LSB: %d events, %d harmed, %d of them STUCK\n", fault.bit, value,
                  spikes ? " for one sample" : "", level, static_cast<int>(events.size()), seen_harmed, seen_stuck);
      if (bench.errors() - directed_errors > 20) bench.fatal("too many mismatches");
    }
  }

  // Clean pulses of both shapes, some of them piled up
  const int level = 100 + static_cast<int>(rng() % 106);
  kp::Stream stream = lane_stream(rng, level, 3);
  std::vector<std::pair<int64_t, double>> pulses;
  std::vector<bool> neutron;
  shaped_pulses(kCleanPulses, 600, pulses, neutron);
  const int64_t cycles = kFirstPulse + kCleanPulses * 600 + 500;
  const std::vector<EventSeen> events =
      run_segment(bench, rng, hold_config(level, 3), stream, pulses, cycles, StuckFault{}, &neutron);
  int clean_stuck = 0;
  for (const EventSeen& event : events) {
    clean_stuck += event.stuck;
    bench.check(!event.stuck, "clean lane at %d LSB: event at sample %" PRId64 " is STUCK", level, event.t);
  }

  // A high bit that lifts the tail for good under a pile-up threshold above a
  // sixteenth of its weight, where no flat top can form
  const int lift_offsets[] = {15, 30, 60, 100};
  for (int value = 0; value <= 1; ++value) {
    const int lift_level = 100 + static_cast<int>(rng() % 106);
    kp::Stream lift_stream = lane_stream(rng, lift_level, 3);
    std::vector<std::pair<int64_t, double>> lift_pulses;
    std::vector<bool> lift_neutron;
    shaped_pulses(kPulses, kSpacing, lift_pulses, lift_neutron);
    StuckFault lift{9, value != 0, {}};
    for (int k = 0; k < kPulses; ++k) {
      const int64_t edge = lift_pulses[static_cast<size_t>(k)].first + lift_offsets[k % 4];
      lift.stretches.push_back({edge, edge + kStretch - 1});
    }
    kp::ChannelConfig lift_config = hold_config(lift_level, 3);
    lift_config.other[11] = 96u << kPuThrLsb;
    const int64_t lift_cycles = kFirstPulse + kPulses * kSpacing + 500;
    const std::vector<EventSeen> lifted =
        run_segment(bench, rng, lift_config, lift_stream, lift_pulses, lift_cycles, lift, &lift_neutron);
    for (const EventSeen& event : lifted) alone.add(event.want);
    std::printf("bit  9 at %d under tails with PU_THR 96, lane at %3d LSB: %d events\n", value, lift_level,
                static_cast<int>(lifted.size()));
  }

  std::printf("harmed %d, STUCK %d, without STUCK %d\n", harmed_count, stuck, unflagged);
  alone.print();
  std::printf("clean lane at %d LSB: %d events, %d STUCK\n", level, static_cast<int>(events.size()), clean_stuck);
  // A spike always ends in a fall to the baseline or starts with one, so it
  // never decides an event alone and need only be met
  for (int rule = 0; rule < AloneTally::kRules; ++rule) {
    if (rule == AloneTally::kSpike) {
      bench.check(alone.fired[rule] >= 1, "%s met by no event", AloneTally::kNames[rule]);
    } else {
      bench.check(alone.counts[rule] >= 1, "%s decided no event alone", AloneTally::kNames[rule]);
    }
  }
  bench.check(events.size() >= 300, "clean lane: only %d events", static_cast<int>(events.size()));
}

}  // namespace

int main(int argc, char** argv) {
  kp::Bench<Vdut> bench(argc, argv, "trig_stuck_span",
                        8 * 40040 + 8 * 26040 + 6 * 80040 + 3 * 500040 + 8 * 62540 + 22 * 98540 + 242540 + 100000);
  const kp::TestList tests = {{"span", [&] { stuck_span(bench); }},
                              {"edges", [&] { stuck_edges(bench); }},
                              {"loose", [&] { stuck_loose(bench); }},
                              {"hold_edges", [&] { stuck_hold_edges(bench); }},
                              {"inside", [&] { stuck_inside(bench); }},
                              {"directed", [&] {
                                 std::mt19937_64 rng(bench.random());
                                 stuck_directed(bench, rng, nullptr);
                               }}};
  return kp::run_tests(bench, tests);
}
