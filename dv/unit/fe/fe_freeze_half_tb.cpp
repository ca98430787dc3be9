// Pulses that peak between half the arm threshold and the threshold: with
// FREEZE_HALF the level freeze keeps them out of the baseline, without it their
// area pulls the baseline up
#include <cstdlib>

#include "kp_fe_tb.h"

namespace {

constexpr int kLevel = 200;
constexpr int kThreshold = 50;
constexpr int64_t kWarmup = 3000;
constexpr int64_t kLength = 60000;

kp::ChannelConfig half_config(bool freeze_half) {
  kp::ChannelConfig config = kp::reset_config();
  config.bl_log2 = 6;
  config.arm_thr = kThreshold;
  config.holdoff = 200;
  config.freeze_timeout = 800;
  config.freeze_half = freeze_half;
  return config;
}

// One pulse of 30 to 45 LSB every 250 to 350 samples, with slow tails
std::vector<kp::FeStimulus> small_pulses(uint64_t seed) {
  kp::StreamShape shape;
  shape.pulse_rate = 0;
  shape.level = kLevel;
  shape.noise = 3;
  shape.rise_min = 0.7;
  shape.rise_max = 1.5;
  shape.decay_min = 40;
  shape.decay_max = 60;
  kp::Stream stream(shape, seed);
  std::mt19937_64 rng(seed);
  std::vector<kp::FeStimulus> stimulus(static_cast<size_t>(kLength));
  int64_t next_pulse = kWarmup;
  for (int64_t n = 0; n < kLength; ++n) {
    if (n == next_pulse) {
      stream.add_pulse(0.5, 30 + static_cast<double>(rng() % 16));
      next_pulse += 250 + static_cast<int64_t>(rng() % 100);
    }
    stimulus[static_cast<size_t>(n)].sample = stream.next();
  }
  return stimulus;
}

// Mean distance of the baseline from the lane level, in LSB
double mean_error(const kp::FeRun& run) {
  double sum = 0;
  for (int64_t n = kWarmup; n < kLength; ++n)
    sum += std::fabs(run.expected_baseline[static_cast<size_t>(n)] / 64.0 - kLevel);
  return sum / static_cast<double>(kLength - kWarmup);
}

// Indices over half the threshold and over the threshold itself, as the model saw them
void count_levels(const kp::FeRun& run, int64_t& over_half, int64_t& over_full) {
  over_half = 0;
  over_full = 0;
  for (int64_t n = kWarmup; n < kLength; ++n) {
    over_half += run.model.y(n) >= int64_t{32} * kThreshold;
    over_full += run.model.over(n);
  }
}

}  // namespace

int main(int argc, char** argv) {
  kp::Bench<Vdut> bench(argc, argv, "fe_freeze_half", 3 * (kLength + 20));
  std::mt19937_64 rng(bench.random());
  const uint64_t seed = rng();

  kp::FeRun half;
  kp::run_fe(bench, rng, half_config(true), small_pulses(seed), half);
  kp::FeRun full;
  kp::run_fe(bench, rng, half_config(false), small_pulses(seed), full);

  int64_t over_half = 0;
  int64_t over_full = 0;
  count_levels(full, over_half, over_full);
  const double error_half = mean_error(half);
  const double error_full = mean_error(full);
  std::printf("%lld indices over half the threshold, %lld over it; baseline %.3f LSB off with FREEZE_HALF, "
              "%.3f LSB without\n",
              static_cast<long long>(over_half), static_cast<long long>(over_full), error_half, error_full);
  bench.check(over_half >= 1000 && over_full == 0, "stimulus missed its corner: %lld over half, %lld over",
              static_cast<long long>(over_half), static_cast<long long>(over_full));
  bench.check(error_half < 0.5, "baseline %.3f LSB off with FREEZE_HALF", error_half);
  bench.check(error_full > 4 * error_half, "baseline %.3f LSB off without FREEZE_HALF, %.3f with it", error_full,
              error_half);
  return bench.finish();
}
