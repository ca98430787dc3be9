// Conditioning and trigger on random pulse streams, configurations and commits
#include "kp_trig_tb.h"

int main(int argc, char** argv) {
  constexpr int kSegments = 20;
  constexpr int64_t kCycles = 50000;
  kp::TrigBench tb(argc, argv, "trig_random", kSegments * (kCycles + 20));

  for (int segment = 0; segment < kSegments; ++segment) {
    kp::Scenario scenario;
    scenario.cycles = kCycles;
    std::mt19937_64& rng = tb.rng();
    scenario.shape.pulse_rate = 1.0 / (20 + static_cast<double>(rng() % 250));
    scenario.shape.level = static_cast<double>(rng() % 4000) - 2000;
    scenario.shape.noise = 1 + static_cast<double>(rng() % 6);
    scenario.shape.gap_rate = (segment % 3 == 0) ? 1.0 / 3000 : 0;
    scenario.shape.step_rate = (segment % 4 == 1) ? 1.0 / 5000 : 0;
    scenario.commit_rate = 1.0 / 4000;
    scenario.shadow_write_rate = 1.0 / 3000;
    scenario.run_toggle_rate = (segment % 5 == 2) ? 1.0 / 5000 : 0;
    scenario.hold_min = 1;
    scenario.hold_max = 20 + static_cast<int>(rng() % 400);
    scenario.next_config = kp::random_config;
    tb.run_segment(scenario);
  }

  tb.print_totals();
  tb.bench.check(tb.total_triggers > 400, "only %lld triggers", static_cast<long long>(tb.total_triggers));
  tb.bench.check(tb.total_timeouts > 20, "only %lld arm timeouts", static_cast<long long>(tb.total_timeouts));
  tb.bench.check(tb.total_takes > 30, "only %lld takes", static_cast<long long>(tb.total_takes));
  return tb.bench.finish();
}
