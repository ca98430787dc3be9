// Snapshot and clear racing with traffic, reset in mid-clear and in mid-traffic
#include "hist_bench.h"

namespace {

enum Kind { kStatus, kWindow, kSnapshot, kClear, kKinds };

// Post a request of one kind so that the unit decides it at the given edge
hist::Result decide_at(hist::Testbench& tb, Kind kind, uint64_t decided) {
  const bool window = kind == kWindow;
  tb.run_until(decided - 1);
  switch (kind) {
    case kStatus:
      tb.post(false, KP_HIST_STATUS);
      break;
    case kWindow:
      tb.post(false, KP_HIST_SPECTRUM(3, 1, 100));
      break;
    case kSnapshot:
      tb.post(true, KP_HIST_CTRL, KP_HIST_CMD_SNAPSHOT);
      break;
    default:
      tb.post(true, KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
      break;
  }
  tb.drain_requests();
  hist::Result result = tb.last();
  tb.bench().check(result.edge == decided + (window ? 2 : 1),
                   "request decided at %" PRIu64 " completed at %" PRIu64, decided, result.edge);
  return result;
}

}  // namespace

int main(int argc, char** argv) {
  hist::Testbench tb(argc, argv, "hist_clear", 2000000);
  auto& bench = tb.bench();
  tb.setup();
  tb.record_percent = 60;
  tb.ready_percent = 80;
  tb.hot_percent = 60;
  tb.request_gap_max = 0;
  tb.traffic = true;

  // Requests decided at every edge around the last edge of a clear
  int refused_last = 0;
  int taken_after = 0;
  for (int offset = -3; offset <= 2; ++offset) {
    for (int kind = 0; kind < kKinds; ++kind) {
      const uint64_t start = tb.write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR).edge;
      const uint64_t decided = start + hist::kClearEdges + static_cast<uint64_t>(offset);
      const hist::Result result = decide_at(tb, static_cast<Kind>(kind), decided);
      const bool refusable = kind != kStatus;
      if (refusable && offset == 0 && result.error) ++refused_last;
      if (refusable && offset == 1 && !result.error) ++taken_after;
      while (tb.model().clearing()) tb.step();
    }
  }
  bench.check(refused_last == 3, "%d requests refused at the last edge of a clear, expected 3",
              refused_last);
  bench.check(taken_after == 3, "%d requests taken right after a clear, expected 3", taken_after);

  // A snapshot with records in flight, then reads of their bins and a clear at once
  uint64_t drained_reads = 0;
  for (int round = 0; round < 40; ++round) {
    tb.run(bench.below(50));
    tb.snapshot();
    const hist::Model& model = tb.model();
    for (const hist::Record& record : tb.latest()) {
      if (!hist::Model::counted(record)) continue;
      const int bin = model.spectrum_bin(record);
      tb.post(false, KP_HIST_SPECTRUM(record.channel, record.cls, bin));
      ++drained_reads;
    }
    tb.post(true, KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
    tb.drain_requests();
    while (tb.model().clearing()) tb.step();
  }

  // Reset in the middle of a clear of a bank full of counts
  if (tb.model().live() != 1) tb.snapshot();
  tb.run(8000);
  tb.snapshot();
  std::vector<uint32_t> before(hist::kSpectra * hist::kBins);
  for (size_t index = 0; index < before.size(); ++index) before[index] = tb.model().bin(1, index).lo;
  tb.write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
  tb.run(1000);
  tb.reset(2);
  const uint64_t release = bench.cycle() + 1;

  // Access in the first cycle after reset
  const hist::Result status = tb.read(KP_HIST_STATUS);
  bench.check(status.edge == release + 2 && status.rdata == 0,
              "status after reset 0x%x at edge %" PRIu64 ", released at %" PRIu64, status.rdata,
              status.edge, release);
  tb.read_frozen();
  uint64_t zeroed = 0;
  uint64_t kept = 0;
  for (size_t index = 0; index < before.size(); ++index) {
    if (before[index] == 0) continue;
    const uint32_t now = tb.model().bin(1, index).lo;
    if (now == 0) ++zeroed;
    if (now == before[index]) ++kept;
  }
  bench.check(zeroed > 20 && kept > 20, "reset in mid-clear: %" PRIu64 " bins zeroed, %" PRIu64
              " kept", zeroed, kept);

  // Reset with records in flight, then exact counting again
  tb.record_percent = 100;
  tb.ready_percent = 100;
  tb.run(3000);
  tb.reset(3);
  tb.setup();
  tb.run(6000);
  tb.traffic = false;
  tb.run(64);
  tb.snapshot();
  tb.read_frozen();

  std::printf("%" PRIu64 " records, %" PRIu64 " clears, %" PRIu64 " reads right after a snapshot, "
              "%" PRIu64 " bins zeroed and %" PRIu64 " kept by the reset in mid-clear, %" PRIu64
              " nonzero bins checked\n",
              tb.records, tb.clears_seen, drained_reads, zeroed, kept, tb.nonzero_checks);
  bench.check(tb.nonzero_checks > 1000, "only %" PRIu64 " nonzero bins checked", tb.nonzero_checks);
  return tb.finish();
}
