// Resets in mid-traffic with the AXI slave reset too, an access in the first
// cycle after each reset, and a block reset alone after disable and drain
#include "dma_bench.h"

using dma::kRecord;
using dma::kTrace;
using dma::ring_reg;

namespace {

void setup(dma::Testbench& tb) {
  const bool was_on = tb.sources_on;
  tb.sources_on = false;
  const uint32_t record_size = 256u * (4 + static_cast<uint32_t>(tb.bench().below(20)));
  tb.setup_ring(kRecord, 0x0100000000ull + 0x100000ull * tb.bench().below(64), record_size, 50,
                record_size / 2);
  tb.setup_ring(kTrace, 0x0200000000ull + 0x100000ull * tb.bench().below(64), 8192, 50, 0);
  tb.sources_on = was_on;
}

}  // namespace

int main(int argc, char** argv) {
  dma::Testbench tb(argc, argv, "dma_reset", 3000000);
  tb.aw_pattern.kind = dma::ReadyPattern::kShortRuns;
  tb.w_pattern.kind = dma::ReadyPattern::kHalf;
  tb.b_delay_max = 40;
  tb.rec_percent = 60;
  tb.trc_percent = 5;

  tb.reset();
  setup(tb);

  // Reset in mid-traffic, with bursts and responses open on both sides
  uint64_t busy_resets = 0;
  for (int round = 0; round < 30; ++round) {
    tb.run(200 + tb.bench().below(4000));
    if (!tb.ref(kRecord).inflight.empty()) ++busy_resets;
    tb.reset(1 + tb.bench().below(6));
    tb.expect_read(ring_reg(kRecord, KP_RING_STATUS), KP_RING_STATUS_IDLE,
                   "RING_STATUS in the first cycle after reset");
    tb.expect_read(ring_reg(kTrace, KP_RING_FLUSH_TIMEOUT), 256, "FLUSH_TIMEOUT after reset");
    tb.expect_read(ring_reg(kRecord, KP_RING_WRITTEN), 0, "WRITTEN after reset");
    setup(tb);
  }
  tb.require(busy_resets > 10, "resets with bursts in flight");
  tb.drain();
  tb.check_all();

  // Software resets the block alone: both rings disabled and idle first. A
  // response left in the interconnect arrives after the reset and is counted.
  tb.sources_on = true;
  tb.run(3000);
  tb.sources_on = false;
  tb.expect_write(ring_reg(kRecord, KP_RING_CTRL), 0, true);
  tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), 0, true);
  const bool idle = tb.run_until(
      [&] {
        return (tb.read(ring_reg(kRecord, KP_RING_STATUS)) & KP_RING_STATUS_IDLE) &&
               (tb.read(ring_reg(kTrace, KP_RING_STATUS)) & KP_RING_STATUS_IDLE);
      },
      100000);
  tb.require(idle, "both rings idle before a block reset");
  tb.drain();
  tb.reset(3, false);
  tb.inject_stray(0);
  tb.expect_read(KP_DMA_PROTOCOL_ERRORS, 0, "DMA_PROTOCOL_ERRORS in the first cycle after reset");
  tb.run(10);
  tb.expect_read(KP_DMA_PROTOCOL_ERRORS, 1, "DMA_PROTOCOL_ERRORS after a stale response");
  setup(tb);
  tb.sources_on = true;
  tb.run(20000);
  tb.drain();
  tb.check_all();
  return tb.finish();
}
