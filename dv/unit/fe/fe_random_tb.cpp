// Conditioning and baseline restorer on random streams, events, gaps and commits
#include "kp_fe_tb.h"

int main(int argc, char** argv) {
  constexpr int kSegments = 10;
  constexpr int64_t kLength = 60000;
  kp::Bench<Vdut> bench(argc, argv, "fe_random", kSegments * (kLength + 20));
  std::mt19937_64 rng(bench.random());
  int64_t blocks = 0;
  int64_t takes = 0;

  for (int segment = 0; segment < kSegments; ++segment) {
    kp::StreamShape shape;
    shape.pulse_rate = 1.0 / (30 + static_cast<double>(rng() % 500));
    shape.level = static_cast<double>(rng() % 8000) - 4000;
    shape.noise = 1 + static_cast<double>(rng() % 8);
    shape.gap_rate = segment % 2 == 0 ? 1.0 / 2000 : 0;
    shape.step_rate = segment % 3 == 0 ? 1.0 / 4000 : 0;
    shape.ramp = segment % 4 == 1 ? 0.01 : 0;
    kp::Stream stream(shape, rng());

    std::vector<kp::FeStimulus> stimulus(static_cast<size_t>(kLength));
    for (kp::FeStimulus& in : stimulus) {
      in.sample = stream.next();
      if (rng() % 3000 == 0) {
        in.take = true;
        in.next = kp::random_config(rng);
        ++takes;
      }
    }
    const int level = static_cast<int>(shape.level) + 30 + static_cast<int>(rng() % 200);
    kp::draw_events(rng, stimulus, level, static_cast<unsigned>(rng() % 101), 1,
                    1 + static_cast<int>(rng() % 2000));

    kp::FeRun run;
    kp::run_fe(bench, rng, kp::random_config(rng), stimulus, run);
    blocks += run.model.blocks();
  }

  std::printf("baseline updates %lld, takes %lld\n", static_cast<long long>(blocks),
              static_cast<long long>(takes));
  bench.check(blocks > 1000, "only %lld baseline updates", static_cast<long long>(blocks));
  return bench.finish();
}
