// Random record streams with snapshots, clears, swaps and register traffic
#include "hist_bench.h"

namespace {

// One register action at random, checked by the reference as it completes
void random_action(hist::Testbench& tb, bool destructive) {
  auto& bench = tb.bench();
  auto& model = tb.model();
  const int choice = static_cast<int>(bench.below(100));
  if (choice < 40) {
    const uint32_t index = static_cast<uint32_t>(bench.below(hist::kBankBins));
    tb.post(false, KP_HIST_WINDOW_BASE + 4u * index);
  } else if (choice < 46) {
    tb.post(true, KP_HIST_CTRL, KP_HIST_CMD_SNAPSHOT);
    for (int i = 0; i < 4; ++i) {
      tb.post(false, KP_HIST_WINDOW_BASE + 4u * static_cast<uint32_t>(bench.below(hist::kBankBins)));
    }
  } else if (choice < 48) {
    if (destructive) tb.post(true, KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
  } else if (choice < 56) {
    tb.post(true, KP_HIST_SHIFT(bench.below(hist::kChannels)), static_cast<uint32_t>(tb.random_shift()));
  } else if (choice < 68) {
    const int bank = bench.chance(85) ? model.psd_active() ^ 1 : model.psd_active();
    tb.post(true, KP_PSD_BOUNDARY(bank, bench.below(128)), static_cast<uint32_t>(bench.random()));
  } else if (choice < 73) {
    tb.post(true, KP_PSD_CTRL, KP_PSD_CTRL_SWAP);
  } else if (choice < 90) {
    static const uint32_t kReads[] = {KP_HIST_CTRL, KP_HIST_STATUS, KP_HIST_SNAP_SEQUENCE, KP_PSD_CTRL,
                                      KP_PSD_STATUS, KP_PSD_SWAP_SEQUENCE, KP_HIST_SHIFT(3),
                                      KP_PSD_BOUNDARY(0, 5), KP_PSD_BOUNDARY(1, 127), 0x080FCu};
    tb.post(false, kReads[bench.below(sizeof kReads / sizeof kReads[0])]);
  } else if (choice < 95) {
    static const uint32_t kRefused[] = {0x08100u, 0x0BFFCu, 0x0C500u, 0x0FFFCu, KP_HIST_WINDOW_BASE};
    const uint32_t addr = kRefused[bench.below(sizeof kRefused / sizeof kRefused[0])];
    tb.post(addr == KP_HIST_WINDOW_BASE || bench.chance(50), addr, 1);
  } else if (choice < 97) {
    tb.post(true, KP_HIST_CTRL, 3);
  } else if (choice < 98) {
    tb.post(true, KP_HIST_CTRL, 0);
  } else if (destructive && bench.chance(30)) {
    tb.drain_requests();
    tb.reset(1 + static_cast<int>(bench.below(4)));
    tb.post(false, KP_HIST_WINDOW_BASE + 4u * static_cast<uint32_t>(bench.below(hist::kBankBins)));
  }
}

}  // namespace

int main(int argc, char** argv) {
  hist::Testbench tb(argc, argv, "hist_random", 6000000);
  auto& bench = tb.bench();
  tb.setup();
  tb.traffic = true;

  for (int round = 0; round < 40; ++round) {
    tb.record_percent = 20 + static_cast<unsigned>(bench.below(81));
    tb.ready_percent = 30 + static_cast<unsigned>(bench.below(71));
    tb.hot_percent = static_cast<unsigned>(bench.below(80));
    for (int action = 0; action < 60; ++action) {
      random_action(tb, true);
      tb.run(bench.below(40));
    }
    tb.drain_requests();
  }

  // Both banks cleared, then traffic without clears or resets, read back whole
  while (tb.model().clearing()) tb.step();
  tb.clear_frozen();
  tb.snapshot();
  tb.clear_frozen();
  for (int action = 0; action < 600; ++action) {
    random_action(tb, false);
    tb.run(bench.below(40));
  }
  tb.traffic = false;
  tb.run(64);
  tb.drain_requests();
  tb.snapshot();
  tb.read_frozen();

  std::printf("%" PRIu64 " records, %" PRIu64 " exact window checks (%" PRIu64
              " nonzero), %" PRIu64 " refused requests, %" PRIu64 " clears\n",
              tb.records, tb.window_checks, tb.nonzero_checks, tb.refused, tb.clears_seen);
  bench.check(tb.records > 10000, "only %" PRIu64 " records", tb.records);
  bench.check(tb.nonzero_checks > 100, "only %" PRIu64 " nonzero bins checked", tb.nonzero_checks);
  bench.check(tb.refused > 50, "only %" PRIu64 " refused requests", tb.refused);
  bench.check(tb.clears_seen > 5, "only %" PRIu64 " clears", tb.clears_seen);
  for (uint64_t gap = 2; gap <= 16; ++gap) {
    bench.check(tb.spacing[gap] > 0, "no repeated bin at a spacing of %" PRIu64 " cycles", gap);
  }
  return tb.finish();
}
