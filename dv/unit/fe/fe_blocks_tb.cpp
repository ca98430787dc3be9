// Block averages at every BL_LOG2 value: the first update lands exactly at the
// index the guard, the block and the four-index lag give
#include "kp_fe_tb.h"

int main(int argc, char** argv) {
  constexpr int64_t kLength = 6000;
  kp::Bench<Vdut> bench(argc, argv, "fe_blocks", 32 * (kLength + 20));
  std::mt19937_64 rng(bench.random());

  for (unsigned field = 0; field < 16; ++field) {
    for (int noisy = 0; noisy < 2; ++noisy) {
      kp::ChannelConfig config = kp::random_config(rng);
      config.bl_log2 = field;
      config.freeze_timeout = 0;
      const int k = config.block_log2();
      kp::StreamShape shape;
      shape.pulse_rate = noisy ? 1.0 / 400 : 0;
      shape.noise = noisy ? 3 : 0;
      shape.level = static_cast<double>(rng() % 16000) - 8000;
      shape.gap_rate = noisy ? 1.0 / 1500 : 0;
      kp::Stream stream(shape, rng());
      std::vector<kp::FeStimulus> stimulus(static_cast<size_t>(kLength));
      for (kp::FeStimulus& in : stimulus) in.sample = stream.next();
      if (noisy) kp::draw_events(rng, stimulus, static_cast<int>(shape.level) + 40, 80, 20, 400);

      kp::FeRun run;
      kp::run_fe(bench, rng, config, stimulus, run);

      // A flat lane: the first block ends at index 16 + 2^k - 1
      if (!noisy) {
        const int64_t first = 16 + (int64_t{1} << k) - 1 + 4;
        const int64_t level = int64_t{64} * static_cast<int64_t>(shape.level);
        bench.check(run.records[static_cast<size_t>(first - 1)].baseline == 0,
                    "BL_LOG2 %u: baseline before index %lld", field, static_cast<long long>(first));
        bench.check(run.records[static_cast<size_t>(first)].baseline == level,
                    "BL_LOG2 %u: baseline %lld at index %lld, expected %lld", field,
                    static_cast<long long>(run.records[static_cast<size_t>(first)].baseline),
                    static_cast<long long>(first), static_cast<long long>(level));
      }
    }
  }
  return bench.finish();
}
