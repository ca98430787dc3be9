// Saturation of the counts at a reduced width
#include "hist_bench.h"

int main(int argc, char** argv) {
  hist::Testbench tb(argc, argv, "hist_saturate", 3000000);
  auto& bench = tb.bench();
  tb.setup();

  const uint32_t count_max = (1u << TB_COUNT_W) - 1u;
  tb.record_percent = 100;
  tb.ready_percent = 70;
  tb.hot_percent = 95;
  tb.traffic = true;
  uint64_t at_max = 0;
  for (int round = 0; round < 2; ++round) {
    tb.run(8000);
    tb.snapshot();
    tb.read_frozen(1);
    for (int index = 0; index < hist::kBankBins; ++index) {
      if (tb.model().bin(tb.model().frozen(), index).lo == count_max) ++at_max;
    }
    tb.clear_frozen();
  }
  std::printf("%" PRIu64 " records, %" PRIu64 " bins read at the maximum count %u\n", tb.records,
              at_max, count_max);
  bench.check(at_max > 20, "only %" PRIu64 " bins reached the maximum", at_max);
  return tb.finish();
}
