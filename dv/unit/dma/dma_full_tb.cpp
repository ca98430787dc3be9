// Small rings and a slow host: records and whole traces dropped as full
#include "dma_bench.h"

using dma::kRecord;
using dma::kTrace;

int main(int argc, char** argv) {
  dma::Testbench tb(argc, argv, "dma_full", 2000000);
  tb.aw_pattern.kind = dma::ReadyPattern::kHalf;
  tb.w_pattern.kind = dma::ReadyPattern::kShortRuns;
  tb.b_delay_max = 20;
  tb.rec_percent = 80;
  tb.trc_percent = 5;
  tb.trc_samples_max = 200;
  tb.consume_gap_max = 3000;

  tb.reset();
  tb.sources_on = false;

  // 16 record slots, one always empty; a trace of 1,024 samples (65 slots)
  // never fits the 64-slot trace ring
  tb.setup_ring(kRecord, 0x0000400000ull, 512, 20, 256);
  tb.setup_ring(kTrace, 0x0000500000ull, 2048, 30, 1024);
  tb.sources_on = true;
  tb.run(200000);
  tb.drain();
  tb.require(tb.ref(kRecord).drop_full > 100, "records dropped as full");
  tb.require(tb.ref(kTrace).drop_full > 10, "traces dropped as full");
  tb.require(tb.ref(kTrace).written > 10, "traces written");
  tb.require(tb.stats(kRecord).wraps > 10, "record ring wraps");
  tb.check_all();

  // With the host stopped the ring takes 15 records and drops the rest
  tb.pause_host();
  tb.trc_percent = 0;
  const uint64_t offered = tb.ref(kRecord).offered;
  const uint64_t written = tb.ref(kRecord).written;
  const uint64_t full = tb.ref(kRecord).drop_full;
  tb.sources_on = true;
  tb.run_until([&] { return tb.ref(kRecord).offered >= offered + 40; }, 10000);
  tb.sources_on = false;
  tb.drain();
  tb.bench().check(tb.ref(kRecord).written - written == 15, "%" PRIu64 " records written, expected 15",
                   tb.ref(kRecord).written - written);
  tb.bench().check(tb.ref(kRecord).drop_full - full == tb.ref(kRecord).offered - offered - 15,
                   "full drops do not make up the rest");
  tb.expect_read(dma::ring_reg(kRecord, KP_RING_STATUS), KP_RING_STATUS_IDLE | KP_RING_STATUS_FULL,
                 "record RING_STATUS when full");
  tb.require(tb.drop_pulses() > 0, "ring drop interrupt");

  // Once the host takes the data the next record is written and FULL clears
  tb.consume_now(kRecord);
  tb.sources_on = true;
  const uint64_t offered_after = tb.ref(kRecord).offered;
  tb.run_until([&] { return tb.ref(kRecord).offered >= offered_after + 1; }, 1000);
  tb.drain();
  tb.check_all();
  tb.expect_read(dma::ring_reg(kRecord, KP_RING_STATUS), KP_RING_STATUS_IDLE, "record RING_STATUS");

  // The smallest rings, one segment each, wrap on every burst
  tb.pause_host();
  for (int ring = 0; ring < dma::kRings; ++ring) {
    tb.expect_write(dma::ring_reg(ring, KP_RING_CTRL), 0, true);
    tb.expect_write(dma::ring_reg(ring, KP_RING_SIZE), 256, true);
    tb.expect_write(dma::ring_reg(ring, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
  }
  tb.clear_stats();
  tb.consume = true;
  tb.consume_gap_max = 100;
  tb.trc_percent = 5;
  tb.trc_samples_max = 60;
  tb.trc_overlong_percent = 20;
  tb.sources_on = true;
  tb.run(100000);
  tb.drain();
  tb.require(tb.stats(kRecord).wraps > 100, "wraps of a 256-byte record ring");
  tb.require(tb.stats(kTrace).wraps > 10, "wraps of a 256-byte trace ring");
  tb.require(tb.ref(kTrace).cuts_full > 10, "overlong traces cut as full");
  tb.check_all();
  return tb.finish();
}
