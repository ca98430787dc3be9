// Pulses that cannot arm stay out of the baseline through the level freeze, and
// a real step of the baseline gets through once the freeze times out
#include <cstdlib>

#include "kp_fe_tb.h"

namespace {

constexpr int kLevel = -500;
constexpr int kStep = 300;
constexpr int64_t kTolerance = 2 * 64;  // 2 LSB in 14.6
constexpr int64_t kWarmup = 3000;
constexpr int64_t kLength = 40000;
constexpr int64_t kStepAt = 30000;

kp::ChannelConfig freeze_config(unsigned freeze_timeout) {
  kp::ChannelConfig config = kp::reset_config();
  config.bl_log2 = 6;
  config.arm_thr = 50;
  config.holdoff = 300;
  config.freeze_timeout = freeze_timeout;
  return config;
}

// Both slots are held all along, so no pulse arms and no index is inside an event
std::vector<kp::FeStimulus> pulses_then_step(uint64_t seed, bool with_step) {
  kp::StreamShape shape;
  shape.pulse_rate = 0;
  shape.level = kLevel;
  shape.noise = 2;
  shape.decay_min = 10;
  shape.decay_max = 60;
  kp::Stream stream(shape, seed);
  std::mt19937_64 rng(seed);
  std::vector<kp::FeStimulus> stimulus(static_cast<size_t>(kLength));
  int64_t next_pulse = kWarmup;
  for (int64_t n = 0; n < kLength; ++n) {
    if (n == next_pulse && n < kStepAt - 2000) {
      stream.add_pulse(0.5, 800 + static_cast<double>(rng() % 2200));
      next_pulse += 800 + static_cast<int64_t>(rng() % 200);
    }
    if (with_step && n == kStepAt) stream.step_level(kStep);
    stimulus[static_cast<size_t>(n)].sample = stream.next();
  }
  return stimulus;
}

int64_t deviation(const kp::FeRun& run, int64_t from, int64_t to, int level) {
  int64_t worst = 0;
  for (int64_t n = from; n < to; ++n) {
    const int64_t off = std::llabs(run.expected_baseline[static_cast<size_t>(n)] - int64_t{64} * level);
    if (off > worst) worst = off;
  }
  return worst;
}

}  // namespace

int main(int argc, char** argv) {
  kp::Bench<Vdut> bench(argc, argv, "fe_freeze", 3 * (kLength + 20));
  std::mt19937_64 rng(bench.random());
  const uint64_t seed = rng();
  constexpr unsigned kTimeout = 800;

  // With the level freeze the baseline holds within the tolerance
  kp::FeRun held;
  kp::run_fe(bench, rng, freeze_config(kTimeout), pulses_then_step(seed, false), held);
  const int64_t held_off = deviation(held, kWarmup, kLength, kLevel);
  std::printf("with the freeze, the baseline strays %lld/64 LSB\n", static_cast<long long>(held_off));
  bench.check(held_off <= kTolerance, "baseline strays %lld/64 LSB with the freeze",
              static_cast<long long>(held_off));

  // Without it the same pulses pull the baseline far off
  kp::FeRun open;
  kp::run_fe(bench, rng, freeze_config(0), pulses_then_step(seed, false), open);
  const int64_t open_off = deviation(open, kWarmup, kLength, kLevel);
  std::printf("without the freeze, the baseline strays %lld/64 LSB\n", static_cast<long long>(open_off));
  bench.check(open_off > 10 * kTolerance, "pulses move the baseline only %lld/64 LSB without the freeze",
              static_cast<long long>(open_off));

  // A step above the arm threshold is frozen out for the timeout, then averaged
  // in. The block open at the step still holds samples of the old level, so the
  // baseline is exact after the guard, two blocks of 2^6 and the four-index lag.
  kp::FeRun stepped;
  kp::run_fe(bench, rng, freeze_config(kTimeout), pulses_then_step(seed, true), stepped);
  const int64_t frozen_until = kStepAt + kTimeout - 1;
  const int64_t settled_from = kStepAt + kTimeout + 16 + 2 * 64 + 4;
  const int64_t before_off = deviation(stepped, kStepAt, frozen_until + 1, kLevel);
  const int64_t after_off = deviation(stepped, settled_from, kLength, kLevel + kStep);
  std::printf("step: %lld/64 LSB off the old level while frozen, %lld/64 off the new one after\n",
              static_cast<long long>(before_off), static_cast<long long>(after_off));
  bench.check(before_off <= kTolerance, "the baseline followed the step during the freeze");
  bench.check(after_off <= kTolerance, "the baseline did not reach the step %lld indices after it",
              static_cast<long long>(settled_from - kStepAt));
  return bench.finish();
}
