// Directed cases of the restorer's tail hold: ended by the guard after the
// re-arm, by FREEZE_TIMEOUT under a baseline step, and by a take
#include <cstdlib>

#include "kp_trig_tb.h"

namespace {

constexpr int kOffset = 100;

kp::ChannelConfig hold_config(std::mt19937_64& rng) {
  kp::ChannelConfig config = kp::directed_config(rng);
  config.bl_log2 = 8;
  config.tail_guard = 256;
  config.gate_start[0] = -8;
  config.gate_end[0] = 199;
  return config;
}

// Poisson pulses of 300 to 3,000 LSB on the offset, with slots always free
kp::Scenario pulse_scenario(int64_t cycles, double rate, double decay_max) {
  kp::Scenario scenario;
  scenario.cycles = cycles;
  scenario.shape.level = kOffset;
  scenario.shape.pulse_rate = rate;
  scenario.shape.amplitude_min = 300;
  scenario.shape.amplitude_max = 3000;
  scenario.shape.decay_min = 30;
  scenario.shape.decay_max = decay_max;
  scenario.hold_min = 1;
  scenario.hold_max = 10;
  return scenario;
}

// Mean distance of the model's baseline from the lane offset, in LSB, over the
// indices from first on
double baseline_error(const kp::SegmentResult& result, int64_t first, int64_t last) {
  double sum = 0;
  for (int64_t n = first; n <= last; ++n)
    sum += std::fabs(result.model.fe().baseline_at(n) / 64.0 - kOffset);
  return sum / static_cast<double>(last - first + 1);
}

}  // namespace

int main(int argc, char** argv) {
  constexpr int64_t kCycles = 200000;
  kp::TrigBench tb(argc, argv, "trig_tail_hold", 6 * (kCycles + 20));
  const int64_t last_index = kCycles - kp::kLiveLag - 1;

  // Pulses with slow tails at 2 Mcps: most holds end TAIL_GUARD after the
  // re-arm, and the baseline stays closer to the offset than without the hold
  double error[2] = {0, 0};
  for (int with_hold = 1; with_hold >= 0; --with_hold) {
    kp::Scenario scenario = pulse_scenario(kCycles, 1.0 / 250, 50);
    scenario.shape.rise_min = 1;
    scenario.shape.rise_max = 2;
    scenario.next_config = [with_hold](std::mt19937_64& rng) {
      kp::ChannelConfig config = hold_config(rng);
      if (!with_hold) config.tail_guard = 0;
      return config;
    };
    const kp::SegmentResult result = tb.run_segment(scenario);
    const kp::HoldEnds& ends = result.model.hold_ends();
    error[with_hold] = baseline_error(result, 5000, last_index);
    std::printf("2 Mcps, TAIL_GUARD %s: holds ended by guard %" PRId64 ", by arm %" PRId64 ", by bound %" PRId64
                ", baseline %.3f LSB from the offset on average\n",
                with_hold ? "256" : "0", ends.guard, ends.arm, ends.bound, error[with_hold]);
    if (with_hold) {
      tb.bench.check(ends.guard >= 100, "only %" PRId64 " holds ended by the guard", ends.guard);
      tb.bench.check(ends.arm >= 20, "only %" PRId64 " holds ended by an arm", ends.arm);
    }
  }
  tb.bench.check(error[1] < 0.5 && error[1] < error[0] / 2,
                 "baseline %.3f LSB from the offset with the hold and %.3f without", error[1], error[0]);

  // A step of 30 LSB during each event keeps the channel from re-arming, so
  // the hold ends FREEZE_TIMEOUT after the event and the restorer follows
  {
    kp::Scenario scenario;
    scenario.cycles = kCycles / 4;
    scenario.shape.level = kOffset;
    scenario.shape.pulse_rate = 0;
    scenario.shape.decay_min = 10;
    scenario.shape.decay_max = 20;
    scenario.hold_min = 1;
    scenario.hold_max = 10;
    scenario.next_config = [](std::mt19937_64& rng) {
      kp::ChannelConfig config = hold_config(rng);
      config.bl_log2 = 5;
      config.freeze_timeout = 300;
      config.tail_guard = 200;
      return config;
    };
    int steps = 0;
    scenario.steer = [&steps](int64_t cycle, kp::Stream& stream, bool&, bool&) {
      if (cycle < 1000) return;
      const int64_t phase = cycle % 2500;
      if (phase == 0) stream.add_pulse(0.5, 1500);
      if (phase == 100) {
        stream.step_level(steps % 2 == 0 ? 30 : -30);
        ++steps;
      }
    };
    const kp::SegmentResult result = tb.run_segment(scenario);
    const kp::HoldEnds& ends = result.model.hold_ends();
    std::printf("steps: holds ended by bound %" PRId64 ", by guard %" PRId64 "\n", ends.bound, ends.guard);
    tb.bench.check(ends.bound >= 8, "only %" PRId64 " holds ended by FREEZE_TIMEOUT", ends.bound);
    tb.bench.check(result.model.triggers().size() >= 16, "only %zu triggers after steps",
                   result.model.triggers().size());
  }

  // Commits during holds: a take ends the hold at once
  {
    kp::Scenario scenario = pulse_scenario(kCycles / 2, 1.0 / 400, 80);
    scenario.commit_rate = 1.0 / 600;
    scenario.next_config = [](std::mt19937_64& rng) {
      kp::ChannelConfig config = hold_config(rng);
      config.tail_guard = 1 + static_cast<unsigned>(rng() % 400);
      return config;
    };
    const kp::SegmentResult result = tb.run_segment(scenario);
    const kp::HoldEnds& ends = result.model.hold_ends();
    std::printf("commits: holds ended by take %" PRId64 "\n", ends.take);
    tb.bench.check(ends.take >= 10, "only %" PRId64 " holds ended by a take", ends.take);
  }

  tb.print_totals();
  return tb.bench.finish();
}
