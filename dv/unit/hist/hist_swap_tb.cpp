// Boundary swaps at every phase of the ratio search, with writes to the
// inactive bank while records still search with it
#include "hist_bench.h"

int main(int argc, char** argv) {
  hist::Testbench tb(argc, argv, "hist_swap", 3000000);
  auto& bench = tb.bench();
  tb.setup();

  tb.stream_at_full_rate();
  tb.hot_percent = 30;
  tb.tie_percent = 15;
  tb.request_gap_max = 0;

  // A swap completes at an edge of either parity against the record stream,
  // which puts every search stage at every step of the search when it lands
  uint64_t parity[2] = {0, 0};
  uint64_t waited = 0;
  uint64_t prompt = 0;
  for (int round = 0; round < 400; ++round) {
    tb.run(bench.below(6));
    const hist::Result swap = tb.write(KP_PSD_CTRL, KP_PSD_CTRL_SWAP);
    ++parity[swap.edge & 1];

    // The old bank is held while its searches finish, so this write waits
    const int old_bank = tb.model().psd_active() ^ 1;
    const uint64_t start = bench.cycle();
    const hist::Result write = tb.write(KP_PSD_BOUNDARY(old_bank, bench.below(127)),
                                        static_cast<uint32_t>(bench.random()));
    bench.check(!write.error, "write to the inactive bank refused");
    if (write.edge - start > 12) {
      ++waited;
    } else {
      ++prompt;
    }
    if (bench.chance(10)) tb.load_boundaries(old_bank, tb.random_boundaries());
    bench.check(tb.write(KP_PSD_BOUNDARY(old_bank ^ 1, 0), 0).error, "write to the active bank taken");
  }
  tb.traffic = false;
  tb.run(64);

  tb.snapshot();
  tb.read_frozen();
  const uint64_t map = tb.frozen_total(true);
  std::printf("%" PRIu64 " records, %" PRIu64 " counted in the map, swaps at even and odd edges "
              "%" PRIu64 " and %" PRIu64 ", writes that waited %" PRIu64 ", prompt %" PRIu64 "\n",
              tb.records, map, parity[0], parity[1], waited, prompt);
  bench.check(map == tb.records, "map holds %" PRIu64 " counts for %" PRIu64 " records", map, tb.records);
  bench.check(parity[0] > 50 && parity[1] > 50, "swaps not spread over both parities");
  bench.check(waited > 50, "only %" PRIu64 " writes waited for the old bank", waited);
  return tb.finish();
}
