// Sustained event rate: 17.9 Mcps offered, eight trees of five tests
#include "tree_forest.h"

int main(int argc, char** argv) {
  tree::TreeBench tb(argc, argv, "tree_rate", 400000);
  tree::ForestMaker maker(tb.bench);
  tree::Traffic traffic(tb, maker);
  tb.traffic = [&traffic]() { traffic(); };

  tb.load_bank(1, maker.full_forest());
  tb.swap();

  // Gates of 150 to 230 samples; features final at random points within them
  traffic.period = 28;
  traffic.min_length = 150;
  traffic.max_length = 230;
  traffic.cancel_percent = 0;
  traffic.triggers_left = 4000;
  const uint64_t start = tb.bench.cycle();
  while (traffic.triggers_left > 0) tb.step();
  const uint64_t cycles = tb.bench.cycle() - start;
  tb.drain(5000);

  const double mean = tb.latency_count ? double(tb.latency_sum) / double(tb.latency_count) : 0.0;
  std::printf("tree_rate: %" PRIu64 " events in %" PRIu64 " cycles, one per %.1f cycles; "
              "class after close: mean %.1f, max %" PRIu64 " cycles\n",
              traffic.events, cycles, double(cycles) / 4000.0, mean, tb.latency_max);

  // Five tests after close, alone, take 30 cycles; allow a few closes together
  tb.bench.check(tb.latency_max <= 60, "class latency %" PRIu64 " cycles at 16 Mcps",
                 tb.latency_max);
  // 16 Mcps is one event every 31.25 cycles
  tb.bench.check(double(cycles) / 4000.0 <= 31.25, "trigger rate below 16 Mcps");
  tb.bench.check(traffic.events == 4000, "%" PRIu64 " of 4000 events released", traffic.events);
  return tb.bench.finish();
}
