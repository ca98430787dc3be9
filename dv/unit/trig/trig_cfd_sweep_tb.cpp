// Fine time and timestamps at every CFD delay with the fraction corners and a
// random fraction, one configuration after another through commits
#include <map>

#include "kp_trig_tb.h"

int main(int argc, char** argv) {
  constexpr int kDelays = 32;
  constexpr unsigned kCorners[] = {0, 1, 32, 63};
  constexpr int kPerDelay = 5;
  constexpr int64_t kCyclesPerConfig = 5000;
  constexpr int64_t kCycles = kDelays * kPerDelay * kCyclesPerConfig;
  kp::TrigBench tb(argc, argv, "trig_cfd_sweep", kCycles + 100);

  // The sweep, in commit order, after the shadow that stands before the first commit
  std::vector<kp::ChannelConfig> sweep(1, kp::reset_config());
  for (int delay = 1; delay <= kDelays; ++delay) {
    for (int choice = 0; choice < kPerDelay; ++choice) {
      kp::ChannelConfig config = kp::random_config(tb.rng());
      config.enable = true;
      config.cfd_delay_field = static_cast<unsigned>(delay - 1);
      config.cfd_fraction = choice < 4 ? kCorners[choice] : 2 + static_cast<unsigned>(tb.rng()() % 30);
      config.arm_thr = 40 + static_cast<unsigned>(tb.rng()() % 200);
      config.arm_timeout = 1023;
      config.freeze_timeout = 0;
      config.bl_log2 = 5;
      config.holdoff = static_cast<unsigned>(tb.rng()() % 200);
      for (int window = 0; window < kp::ChannelConfig::kWindows; ++window) {
        config.gate_start[window] = -16;
        config.gate_end[window] = static_cast<int>(tb.rng()() % 120);
      }
      sweep.push_back(config);
    }
  }

  kp::Scenario scenario;
  scenario.cycles = kCycles;
  scenario.shape.pulse_rate = 1.0 / 120;
  scenario.shape.amplitude_min = 300;
  scenario.shape.noise = 2;
  scenario.shape.level = -700;
  scenario.hold_min = 1;
  scenario.hold_max = 100;
  size_t next = 0;
  scenario.next_config = [&](std::mt19937_64&) {
    return sweep[next < sweep.size() ? next++ : sweep.size() - 1];
  };
  scenario.steer = [&](int64_t cycle, kp::Stream&, bool& commit, bool&) {
    commit = commit || (cycle > 0 && cycle % kCyclesPerConfig == 0);
  };
  const kp::SegmentResult result = tb.run_segment(scenario);

  // Every delay and fraction of the sweep must have produced crossings
  std::map<std::pair<int, unsigned>, int> count;
  for (const kp::TriggerEvent& trigger : result.model.triggers()) ++count[{trigger.delay, trigger.fraction}];
  for (size_t i = 1; i < sweep.size(); ++i) {
    const kp::ChannelConfig& config = sweep[i];
    const int seen = count[{config.cfd_delay(), config.cfd_fraction}];
    tb.bench.check(seen >= 3, "delay %d fraction %u: %d triggers", config.cfd_delay(), config.cfd_fraction,
                   seen);
  }
  tb.print_totals();
  return tb.bench.finish();
}
