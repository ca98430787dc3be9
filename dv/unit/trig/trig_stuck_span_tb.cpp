// Stuck bits judged over each event's span with the lane windows off, at the
// use-case noise and settings. span: a bit sticks between two events at 1 Mcps,
// and every later event is STUCK, no earlier one. edges: a bit stuck at 0 or 1
// under pulses just below and just above each edge of its block.
#include "../fe/kp_fault_model.h"
#include "../fe/kp_fe_check.h"
#include "Vdut.h"
#include "kp_slot_meta.h"
#include "kp_tb.h"
#include "kp_trig_model.h"
#include "kp_trig_tb.h"

namespace {

constexpr int kReasonStuck = 0;
constexpr int kSpanFirst = -8;
constexpr int kSpanLast = 199;
constexpr int kStuckBits = 13;
constexpr int kPuThrLsb = 16;
constexpr int kPuThrMask = 0x3fff;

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

// The per-event rule over the valid samples of a span: the range, a higher
// bit, and with a nonzero pile-up threshold the two steps. y is taken with the
// baseline of the sample.
struct SpanVerdict {
  bool stuck = false;
  bool by_step_only = false;
};

SpanVerdict span_stuck(const std::vector<kp::Sample>& samples, const std::vector<int>& baselines, int64_t first,
                       int64_t last, int pu_thr) {
  bool any = false;
  unsigned all_and = 0, all_or = 0;
  int low = 0, high = 0;
  int fall = 0;
  int dip_rise = 0;
  for (int64_t j = std::max<int64_t>(first, 0); j <= last; ++j) {
    const kp::Sample& sample = samples[static_cast<size_t>(j)];
    if (!sample.valid) continue;
    const kp::Sample& before = samples[static_cast<size_t>(std::max<int64_t>(j - 1, 0))];
    if (pu_thr != 0 && j > first && j > 0 && before.valid) {
      fall = std::max(fall, before.x - sample.x);
      const int64_t y = 64 * static_cast<int64_t>(before.x) - baselines[static_cast<size_t>(j - 1)];
      if (y < -32 * static_cast<int64_t>(pu_thr)) dip_rise = std::max(dip_rise, sample.x - before.x);
    }
    const unsigned bits = static_cast<unsigned>(sample.x) & 0x3fffu;
    all_and = any ? (all_and & bits) : bits;
    all_or = any ? (all_or | bits) : bits;
    low = any ? std::min(low, sample.x) : sample.x;
    high = any ? std::max(high, sample.x) : sample.x;
    any = true;
  }
  const unsigned moved = all_and ^ all_or;
  bool by_range = false;
  bool by_step = false;
  for (int i = 0; any && i < kStuckBits; ++i) {
    if (moved & (1u << i)) continue;
    by_range = by_range || high - low > (2 << i) || (moved >> (i + 1)) != 0;
    by_step = by_step || 2 * fall > (1 << i) || 2 * dip_rise > (1 << i);
  }
  return SpanVerdict{by_range || by_step, by_step && !by_range};
}

struct EventSeen {
  int64_t t = 0;
  bool stuck = false;
  SpanVerdict want;
};

// One run of the channel from reset with one set, pulses started at their
// cycles and a bit forced from fault_at on. The reference gives the triggers
// and the baselines, and each trigger is matched to its close in order.
std::vector<EventSeen> run_segment(kp::Bench<Vdut>& bench, std::mt19937_64& rng, const kp::ChannelConfig& config,
                                   kp::Stream& stream, const std::vector<std::pair<int64_t, double>>& pulses,
                                   int64_t cycles, int64_t fault_at, int stuck_bit, bool stuck_value) {
  Vdut& dut = *bench.dut;
  kp::reset_channel(bench);
  kp::ChannelState state;
  state.shadows.push_back(config);
  std::vector<kp::Sample> samples;
  std::vector<kp::ChannelCycle> records(static_cast<size_t>(cycles) + 2);
  std::vector<kp::Bits> metas(static_cast<size_t>(cycles) + 2);
  size_t next_pulse = 0;
  auto release_delay = [&]() -> int64_t { return 2 + static_cast<int64_t>(rng() % 5); };
  auto same_config = [&]() { return config; };

  dut.rst_n = 1;
  for (int64_t k = 0; k <= cycles; ++k) {
    const int64_t cycle = k - 1;
    while (next_pulse < pulses.size() && pulses[next_pulse].first == k) {
      stream.add_pulse(0.5, pulses[next_pulse].second);
      ++next_pulse;
    }
    kp::Sample sample = stream.next();
    if (k >= fault_at) kp::force_bit(sample, stuck_bit, stuck_value);
    samples.push_back(sample);

    kp::ChannelControl control;
    control.commit = cycle == 2;
    const kp::ChannelCycle seen = kp::drive_channel(bench, state, k, sample, control, release_delay, same_config);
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
  std::vector<EventSeen> events;
  size_t matched = 0;
  for (const kp::TriggerEvent& want : model.triggers()) {
    if (matched >= state.closes.size()) break;
    const int64_t cycle = state.closes[matched].first;
    const int slot = state.closes[matched].second;
    ++matched;
    const int64_t first = want.t + kSpanFirst;
    const int64_t last = want.t + kSpanLast;
    if (last > last_index) break;
    EventSeen event;
    event.t = want.t;
    event.stuck = (kp::meta_field(metas[static_cast<size_t>(cycle + 1)], slot, kp::kMetaReason, 12) >>
                   kReasonStuck) & 1u;
    event.want = span_stuck(samples, baselines, first, last, pu_thr);
    bench.check(event.stuck == event.want.stuck, "STUCK %d at close of the trigger at sample %" PRId64,
                event.stuck, want.t);
    events.push_back(event);
  }
  return events;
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

    const std::vector<EventSeen> events =
        run_segment(bench, rng, use_case_config(level), stream, pulses, kCycles, fault_at, stuck_bit, stuck_value);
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
// 0, and is only shifted by one stuck at 1, which no span rule can see.
void stuck_edges(kp::Bench<Vdut>& bench) {
  constexpr int64_t kCycles = 26000;
  constexpr int64_t kSpacing = 1000;
  constexpr int64_t kFaultAt = 200;
  constexpr int64_t kFirstPulse = 2000;
  constexpr double kRise = 1.0;
  std::mt19937_64 rng(bench.random());
  int folds_by_step = 0;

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
      const std::vector<EventSeen> events =
          run_segment(bench, rng, config, stream, pulses, kCycles, kFaultAt, bit, value != 0);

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
          bench.check(!event.stuck, "bit %d at %d: pulse %s at sample %" PRId64 " is STUCK", bit, value,
                      kEdgeNames[kind], event.t);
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
  std::printf("folded pulses caught by a step alone %d\n", folds_by_step);
}

}  // namespace

int main(int argc, char** argv) {
  kp::Bench<Vdut> bench(argc, argv, "trig_stuck_span", 8 * 40040 + 8 * 26040);
  const kp::TestList tests = {{"span", [&] { stuck_span(bench); }}, {"edges", [&] { stuck_edges(bench); }}};
  return kp::run_tests(bench, tests);
}
