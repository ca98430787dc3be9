// Lane fault detectors: stuck bits, over-range runs and drift, random and directed
#include <algorithm>

#include "kp_fe_tb.h"

namespace {

kp::ChannelConfig fault_config(std::mt19937_64& rng, const kp::FaultConfig& fault) {
  kp::ChannelConfig config = kp::random_config(rng);
  fault.apply(config);
  return config;
}

kp::FaultConfig random_fault(std::mt19937_64& rng) {
  kp::FaultConfig fault;
  fault.stuck_window = rng() % 8 == 0 ? 0 : 4 + static_cast<unsigned>(rng() % 600);
  fault.ovr_run_limit = rng() % 8 == 0 ? 0 : 1 + static_cast<unsigned>(rng() % 12);
  fault.drift_dist = rng() % 4 == 0 ? 0 : static_cast<unsigned>(rng() % 20000);
  fault.drift_slope = rng() % 4 == 0 ? 0 : static_cast<unsigned>(rng() % 4000);
  fault.bl_ref = static_cast<int>(rng() % 400000) - 200000;
  fault.capture = (rng() & 1) != 0;
  return fault;
}

}  // namespace

int main(int argc, char** argv) {
  constexpr int kSegments = 8;
  constexpr int64_t kLength = 20000;
  kp::Bench<Vdut> bench(argc, argv, "fe_faults", (kSegments + 8) * (kLength + 40));
  std::mt19937_64 rng(bench.random());
  kp::FaultCounts total;
  auto add = [&](const kp::FeRun& run) {
    total.stuck_windows += run.counts.stuck_windows;
    total.over_range_runs += run.counts.over_range_runs;
    total.drifts += run.counts.drifts;
    total.drift_checks += run.counts.drift_checks;
  };

  // Random streams with stuck bits, over-range bursts, ramps and commits
  for (int segment = 0; segment < kSegments; ++segment) {
    kp::StreamShape shape;
    shape.pulse_rate = 1.0 / (40 + static_cast<double>(rng() % 300));
    shape.level = static_cast<double>(rng() % 4000) - 2000;
    shape.amplitude_max = segment % 2 == 0 ? 12000 : 3000;
    shape.gap_rate = segment % 3 == 0 ? 1.0 / 1500 : 0;
    shape.ramp = segment % 4 == 1 ? 0.02 * ((rng() & 1) ? 1 : -1) : 0;
    kp::Stream stream(shape, rng());
    const int stuck_bit = static_cast<int>(rng() % 13);
    const bool stuck_value = (rng() & 1) != 0;

    std::vector<kp::FeStimulus> stimulus(static_cast<size_t>(kLength));
    bool running = false;
    for (int64_t n = 0; n < kLength; ++n) {
      kp::FeStimulus& in = stimulus[static_cast<size_t>(n)];
      in.sample = stream.next();
      if (segment % 2 == 1 && n > kLength / 3) kp::force_bit(in.sample, stuck_bit, stuck_value);
      if (rng() % 2500 == 0) running = !running;
      in.run = running;
      if (rng() % 2000 == 0) {
        in.take = true;
        in.next = fault_config(rng, random_fault(rng));
      }
    }
    kp::draw_events(rng, stimulus, static_cast<int>(shape.level) + 100, 50, 1, 400);
    kp::FeRun run;
    kp::run_fe(bench, rng, fault_config(rng, random_fault(rng)), stimulus, run);
    add(run);
  }

  // High-order bit stuck at 1 under small pulses around a negative baseline:
  // the range never exceeds 2^13, so only bit 13 moving can flag bit 12
  {
    kp::StreamShape shape;
    shape.level = -70;
    shape.noise = 2;
    shape.pulse_rate = 1.0 / 200;
    shape.amplitude_min = 900;
    shape.amplitude_max = 900;
    shape.rise_min = 1;
    shape.rise_max = 1;
    shape.decay_min = 5;
    shape.decay_max = 5;
    kp::Stream stream(shape, rng());
    kp::FaultConfig fault;
    fault.stuck_window = 512;
    std::vector<kp::FeStimulus> stimulus(static_cast<size_t>(kLength));
    for (kp::FeStimulus& in : stimulus) {
      in.sample = stream.next();
      kp::force_bit(in.sample, 12, true);
    }
    kp::FeRun run;
    kp::ChannelConfig config = kp::random_config(rng);
    config.other.assign(16, 0);
    fault.apply(config);
    kp::run_fe(bench, rng, config, stimulus, run);
    add(run);
    bool bit12 = false;
    for (const kp::FaultRecord& record : run.faults) bit12 = bit12 || (record.stuck & (1u << 12)) != 0;
    bench.check(bit12, "bit 12 stuck at 1 under a negative baseline was never flagged");
    int low = 8191;
    int high = -8192;
    for (const kp::FeStimulus& in : stimulus) {
      low = std::min(low, in.sample.x);
      high = std::max(high, in.sample.x);
    }
    bench.check(high - low <= (2 << 12), "range %d would flag bit 12 by itself", high - low);
  }

  // Over-range runs at and around the limit, broken by valid and invalid samples
  {
    kp::FaultConfig fault;
    fault.ovr_run_limit = 6;
    std::vector<kp::FeStimulus> stimulus;
    for (int repeat = 0; repeat < 40; ++repeat) {
      for (int burst = 4; burst <= 8; ++burst) {
        for (int i = 0; i < burst; ++i) {
          kp::FeStimulus in;
          in.sample.x = 8191;
          in.sample.valid = true;
          in.sample.overrange = true;
          stimulus.push_back(in);
        }
        kp::FeStimulus breaker;
        breaker.sample.x = 100;
        breaker.sample.valid = (repeat & 1) != 0;
        breaker.sample.overrange = !breaker.sample.valid;
        stimulus.push_back(breaker);
      }
    }
    kp::ChannelConfig config = kp::random_config(rng);
    config.other.assign(16, 0);
    fault.apply(config);
    kp::FeRun run;
    kp::run_fe(bench, rng, config, stimulus, run);
    add(run);
    bench.check(run.counts.over_range_runs == 40 * 3, "%lld over-range run samples, expected 120",
                static_cast<long long>(run.counts.over_range_runs));
  }

  // Drift by distance and by slope on slow and fast ramps of +/-200 LSB, with
  // the reference captured where RUN rises
  for (int ramp = 0; ramp < 4; ++ramp) {
    const double step = (ramp < 2 ? 200.0 / 15000 : 200.0 / 1500) * ((ramp & 1) ? -1 : 1);
    kp::StreamShape shape;
    shape.level = 300;
    shape.noise = 1;
    shape.pulse_rate = 1.0 / 400;
    shape.amplitude_max = 2000;
    shape.ramp = 0;
    kp::Stream stream(shape, rng());
    kp::FaultConfig fault;
    fault.drift_dist = 64 * 100;
    fault.drift_slope = 64 * 2;
    fault.capture = true;
    kp::ChannelConfig config = kp::random_config(rng);
    config.other.assign(16, 0);
    config.gate_start[0] = -8;
    config.gate_end[0] = 200;
    fault.apply(config);
    std::vector<kp::FeStimulus> stimulus(static_cast<size_t>(kLength));
    for (int64_t n = 0; n < kLength; ++n) {
      kp::FeStimulus& in = stimulus[static_cast<size_t>(n)];
      if (n > 3000) stream.step_level(step);
      if (static_cast<double>(n - 3000) * std::abs(step) > 200) stream.step_level(-step);
      in.sample = stream.next();
      in.run = n > 2000;
    }
    kp::FeRun run;
    kp::run_fe(bench, rng, config, stimulus, run);
    add(run);
    bench.check(run.counts.drifts > 0, "ramp %d never judged as drift", ramp);
  }

  std::printf("stuck windows %lld, over-range run samples %lld, drift %lld of %lld\n",
              static_cast<long long>(total.stuck_windows), static_cast<long long>(total.over_range_runs),
              static_cast<long long>(total.drifts), static_cast<long long>(total.drift_checks));
  bench.check(total.stuck_windows > 20, "only %lld stuck windows",
              static_cast<long long>(total.stuck_windows));
  bench.check(total.drifts > 100, "only %lld drift verdicts", static_cast<long long>(total.drifts));
  return bench.finish();
}
