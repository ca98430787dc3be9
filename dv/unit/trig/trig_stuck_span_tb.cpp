// A converter bit that sticks between two events at 1 Mcps: every later event is
// STUCK by its own span, and no earlier one is, at the use-case noise and
// settings with the lane windows off
#include "../fe/kp_fault_model.h"
#include "../fe/kp_fe_check.h"
#include "Vdut.h"
#include "kp_slot_meta.h"
#include "kp_tb.h"
#include "kp_trig_model.h"

namespace {

constexpr int kReasonStuck = 0;
constexpr int kSpanFirst = -8;
constexpr int kSpanLast = 199;
constexpr int kStuckBits = 13;

struct Record {
  bool slot_free = false;
  bool pending = false;
  int64_t commit_edge = 0;
  size_t shadow = 0;
};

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

// The per-event rule on the valid raw samples of a span
bool span_stuck(const std::vector<kp::Sample>& samples, int64_t first, int64_t last) {
  bool any = false;
  unsigned all_and = 0, all_or = 0;
  int low = 0, high = 0;
  for (int64_t j = std::max<int64_t>(first, 0); j <= last; ++j) {
    const kp::Sample& sample = samples[static_cast<size_t>(j)];
    if (!sample.valid) continue;
    const unsigned bits = static_cast<unsigned>(sample.x) & 0x3fffu;
    all_and = any ? (all_and & bits) : bits;
    all_or = any ? (all_or | bits) : bits;
    low = any ? std::min(low, sample.x) : sample.x;
    high = any ? std::max(high, sample.x) : sample.x;
    any = true;
  }
  const unsigned moved = all_and ^ all_or;
  for (int i = 0; any && i < kStuckBits; ++i) {
    if (moved & (1u << i)) continue;
    if (high - low > (2 << i) || (moved >> (i + 1)) != 0) return true;
  }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  constexpr int kSegments = 8;
  constexpr int64_t kCycles = 40000;
  kp::Bench<Vdut> bench(argc, argv, "trig_stuck_span", kSegments * (kCycles + 40));
  std::mt19937_64 rng(bench.random());
  Vdut& dut = *bench.dut;
  int64_t before_fault = 0;
  int64_t after_fault = 0;
  int64_t after_small = 0;
  int64_t flagged_after = 0;
  int64_t flagged_before = 0;
  int64_t phantom = 0;
  int64_t phantom_flagged = 0;

  for (int segment = 0; segment < kSegments; ++segment) {
    dut.rst_n = 0;
    dut.cfg_pending = 0;
    dut.slot_release = 0;
    dut.status_clear = 0;
    for (int i = 0; i < 3; ++i) bench.tick();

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

    std::vector<kp::ChannelConfig> shadows(1, use_case_config(level));
    std::vector<kp::Sample> samples;
    std::vector<Record> records(static_cast<size_t>(kCycles) + 2);
    std::vector<std::pair<int64_t, int>> closes;
    std::vector<kp::Bits> metas(static_cast<size_t>(kCycles) + 2);
    std::vector<double> amplitude_at(static_cast<size_t>(kCycles) + 2, 0.0);
    bool pending = false;
    int64_t commit_edge = 0;
    int64_t release_at[2] = {-100, -100};
    size_t next_pulse = 0;

    dut.rst_n = 1;
    for (int64_t k = 0; k <= kCycles; ++k) {
      const int64_t cycle = k - 1;
      while (next_pulse < pulses.size() && pulses[next_pulse].first == k) {
        stream.add_pulse(0.5, pulses[next_pulse].second);
        amplitude_at[static_cast<size_t>(k)] = pulses[next_pulse].second;
        ++next_pulse;
      }
      kp::Sample sample = stream.next();
      if (k >= fault_at) kp::force_bit(sample, stuck_bit, stuck_value);
      samples.push_back(sample);
      dut.s_adc_data = static_cast<uint16_t>(sample.x & 0x3fff);
      dut.s_adc_valid = sample.valid;
      dut.s_adc_overrange = sample.overrange;

      const bool commit = cycle == 2;
      uint32_t release = 0;
      for (int slot = 0; slot < 2; ++slot) {
        if (release_at[slot] == cycle) release |= 1u << slot;
      }
      kp::put(dut.cfg_shadow, shadows.back().pack());
      dut.cfg_pending = pending;
      dut.run = 1;
      dut.slot_release = release;
      dut.time_lagged = 0;
      bench.settle();
      const bool take = dut.cfg_take;
      if (cycle >= 0) {
        Record& record = records[static_cast<size_t>(cycle)];
        record.slot_free = (dut.slot_busy & 3u) != 3u;
        record.pending = pending;
        record.commit_edge = commit_edge;
        record.shadow = shadows.size() - 1;
      }
      for (int slot = 0; slot < 2; ++slot) {
        if ((dut.slot_close >> slot) & 1u) {
          closes.push_back({cycle, slot});
          release_at[slot] = cycle + 2 + static_cast<int64_t>(rng() % 5);
        }
      }
      const bool still_pending = pending && !take;
      if (commit && !still_pending) commit_edge = k;
      pending = still_pending || commit;

      bench.tick();
      metas[static_cast<size_t>(k)] = kp::get(dut.slot_meta, 2 * kp::kMetaWidth);
    }

    // Triggers from the reference, in close order
    kp::ChannelModel model(kp::reset_config());
    const int64_t last_index = kCycles - kp::kLiveLag - 1;
    for (int64_t n = 0; n <= last_index; ++n) {
      const Record& at_arm = records[static_cast<size_t>(n + kp::kArmLag)];
      kp::IndexInputs in;
      in.sample = samples[static_cast<size_t>(n)];
      in.run = true;
      in.slot_free = at_arm.slot_free;
      in.pending = at_arm.pending;
      in.commit_edge = at_arm.commit_edge;
      in.shadow = shadows[at_arm.shadow];
      model.step(n, in);
    }

    size_t matched = 0;
    for (const kp::TriggerEvent& want : model.triggers()) {
      if (matched >= closes.size()) break;
      const int64_t cycle = closes[matched].first;
      const int slot = closes[matched].second;
      ++matched;
      const int64_t first = want.t + kSpanFirst;
      const int64_t last = want.t + kSpanLast;
      if (last >= static_cast<int64_t>(samples.size())) break;
      const bool stuck = (kp::meta_field(metas[static_cast<size_t>(cycle + 1)], slot, kp::kMetaReason, 12) >>
                          kReasonStuck) & 1u;
      bench.check(stuck == span_stuck(samples, first, last), "STUCK %d at close of the trigger at sample %" PRId64,
                  stuck, want.t);
      if (last < fault_at) {
        ++before_fault;
        flagged_before += stuck;
        bench.check(!stuck, "event at sample %" PRId64 " before the fault is STUCK", want.t);
      } else if (first > fault_at) {
        // A stuck bit of weight 64 or more turns the noise on a pulse tail that
        // crosses one of its edges into steps that arm the channel. Such an
        // event has no pulse of its own and may be too narrow for the rule, so
        // it is only counted here; the lane windows catch it.
        double amplitude = 0;
        for (int64_t j = want.t - 20; j <= want.t; ++j) {
          if (j >= 0) amplitude = std::max(amplitude, amplitude_at[static_cast<size_t>(j)]);
        }
        if (amplitude == 0) {
          ++phantom;
          phantom_flagged += stuck;
          continue;
        }
        ++after_fault;
        flagged_after += stuck;
        bench.check(stuck, "event at sample %" PRId64 " after bit %d stuck at %d is not STUCK", want.t,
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
  return bench.finish();
}
