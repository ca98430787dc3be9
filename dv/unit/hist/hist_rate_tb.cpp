// Sustained rate: one record every two cycles, every one counted exactly
#include "hist_bench.h"

int main(int argc, char** argv) {
  hist::Testbench tb(argc, argv, "hist_rate", 2000000);
  auto& bench = tb.bench();
  tb.setup();

  tb.stream_at_full_rate();
  tb.hot_percent = 50;
  const uint64_t window = 60000;
  const uint64_t first = tb.records;
  tb.run(window);
  const uint64_t offered = tb.records - first;
  tb.traffic = false;
  tb.run(64);

  tb.snapshot();
  tb.read_frozen();
  const uint64_t spectra = tb.frozen_total(false);
  const uint64_t map = TB_ENABLE_PSD_MAP ? tb.frozen_total(true) : offered;
  const double rate = static_cast<double>(spectra) / static_cast<double>(window);
  std::printf("records per cycle counted: %.4f (%" PRIu64 " handed over, %" PRIu64
              " in the spectra, %" PRIu64 " in the map)\n",
              rate, offered, spectra, map);
  bench.check(offered == window / 2, "%" PRIu64 " records offered in %" PRIu64 " cycles", offered, window);
  bench.check(spectra == offered, "spectra hold %" PRIu64 " counts for %" PRIu64 " records", spectra, offered);
  bench.check(map == offered, "map holds %" PRIu64 " counts for %" PRIu64 " records", map, offered);
  bench.check(rate >= 0.5, "counted %.4f records per cycle, expected 0.5", rate);
  bench.check(tb.spacing[2] > 1000, "only %" PRIu64 " back-to-back repeats", tb.spacing[2]);
  return tb.finish();
}
