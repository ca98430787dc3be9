// Register reset values and refusals, disable and drain, re-enable, and ring
// layout changes only while disabled and idle
#include "dma_bench.h"

using dma::kRecord;
using dma::kTrace;
using dma::ring_reg;

namespace {

void check_reset_values(dma::Testbench& tb) {
  struct ResetValue {
    uint32_t reg;
    uint32_t value;
    const char* name;
  };
  static const ResetValue kValues[] = {
      {KP_RING_BASE_LO, 0, "BASE_LO"},
      {KP_RING_BASE_HI, 0, "BASE_HI"},
      {KP_RING_SIZE, 0, "SIZE"},
      {KP_RING_HEAD, 0, "HEAD"},
      {KP_RING_TAIL, 0, "TAIL"},
      {KP_RING_CTRL, 0, "RING_CTRL"},
      {KP_RING_STATUS, KP_RING_STATUS_IDLE, "RING_STATUS"},
      {KP_RING_FLUSH_TIMEOUT, 256, "FLUSH_TIMEOUT"},
      {KP_RING_IRQ_THRESHOLD, 0, "IRQ_THRESHOLD"},
      {KP_RING_ERR_ADDR_LO, 0, "ERR_ADDR_LO"},
      {KP_RING_ERR_ADDR_HI, 0, "ERR_ADDR_HI"},
      {KP_RING_WRITTEN, 0, "WRITTEN"},
      {KP_RING_DROP_FULL, 0, "DROP_FULL"},
      {KP_RING_DROP_ERROR, 0, "DROP_ERROR"},
      {KP_RING_DROP_DISABLED, 0, "DROP_DISABLED"},
  };
  for (int ring = 0; ring < dma::kRings; ++ring) {
    for (const ResetValue& entry : kValues) {
      tb.expect_read(ring_reg(ring, entry.reg), entry.value, entry.name);
    }
  }
  tb.expect_read(KP_DMA_PROTOCOL_ERRORS, 0, "DMA_PROTOCOL_ERRORS");
}

void check_refusals(dma::Testbench& tb, int ring) {
  // Words that name no register read 0 and take writes without effect
  tb.expect_write(ring_reg(ring, 0x3Cu), 0xFFFFFFFFu, true);
  tb.expect_read(ring_reg(ring, 0x3Cu), 0, "unnamed ring word");
  tb.expect_write(ring_reg(ring, KP_RING_HEAD), 0x100u, true);
  tb.expect_read(ring_reg(ring, KP_RING_HEAD), 0, "HEAD after a write");

  tb.expect_write(ring_reg(ring, KP_RING_SIZE), 0, false);
  tb.expect_write(ring_reg(ring, KP_RING_SIZE), 0xFFu, false);
  tb.expect_write(ring_reg(ring, KP_RING_SIZE), (16u << 20) + 256u, false);
  tb.expect_write(ring_reg(ring, KP_RING_SIZE), 0x80000000u, false);
  tb.expect_write(ring_reg(ring, KP_RING_SIZE), 16u << 20, true);
  tb.expect_read(ring_reg(ring, KP_RING_SIZE), 16u << 20, "SIZE of 16 MiB");
  tb.expect_write(ring_reg(ring, KP_RING_SIZE), 0x1234u, true);
  tb.expect_read(ring_reg(ring, KP_RING_SIZE), 0x1200u, "SIZE low bits");

  tb.expect_write(ring_reg(ring, KP_RING_TAIL), 0x10u, false);
  tb.expect_write(ring_reg(ring, KP_RING_TAIL), 0x1200u, false);
  tb.expect_write(ring_reg(ring, KP_RING_TAIL), 0x11E0u, true);
  tb.expect_read(ring_reg(ring, KP_RING_TAIL), 0x11E0u, "TAIL");

  // A layout write clears head, tail and the write offset
  tb.expect_write(ring_reg(ring, KP_RING_BASE_LO), 0xDEADBEEFu, true);
  tb.expect_read(ring_reg(ring, KP_RING_BASE_LO), 0xDEADBE00u, "BASE_LO low bits");
  tb.expect_read(ring_reg(ring, KP_RING_TAIL), 0, "TAIL after a BASE write");
  tb.expect_write(ring_reg(ring, KP_RING_BASE_HI), 0x1A5u, true);
  tb.expect_read(ring_reg(ring, KP_RING_BASE_HI), 0xA5u, "BASE_HI");

  // No layout change while enabled
  tb.expect_write(ring_reg(ring, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
  tb.expect_write(ring_reg(ring, KP_RING_BASE_LO), 0x1000u, false);
  tb.expect_write(ring_reg(ring, KP_RING_BASE_HI), 0, false);
  tb.expect_write(ring_reg(ring, KP_RING_SIZE), 0x1000u, false);
  tb.expect_read(ring_reg(ring, KP_RING_BASE_LO), 0xDEADBE00u, "BASE_LO after a refused write");
  tb.expect_write(ring_reg(ring, KP_RING_CTRL), 0, true);
}

}  // namespace

int main(int argc, char** argv) {
  dma::Testbench tb(argc, argv, "dma_disable", 3000000);
  tb.aw_pattern.kind = dma::ReadyPattern::kShortRuns;
  tb.w_pattern.kind = dma::ReadyPattern::kHalf;
  tb.b_delay_max = 30;
  tb.rec_percent = 40;
  tb.trc_percent = 2;

  tb.reset();
  tb.sources_on = false;
  check_reset_values(tb);
  tb.expect_read(0x02084u, 0, "unnamed DMA word");
  tb.expect_write(0x020FCu, 0xFFFFFFFFu, true);
  tb.expect_read(0x03000u, 0, "word outside the DMA page");
  check_refusals(tb, kRecord);
  check_refusals(tb, kTrace);

  // Records offered to a disabled ring are discarded and counted
  tb.setup_ring(kRecord, 0x0000100000ull, 2048, 40, 512);
  tb.setup_ring(kTrace, 0x0000200000ull, 4096, 40, 0);
  tb.expect_write(ring_reg(kRecord, KP_RING_CTRL), 0, true);
  tb.sources_on = true;
  tb.run(2000);
  tb.require(tb.ref(kRecord).drop_disabled > 100, "records discarded while disabled");
  tb.expect_write(ring_reg(kRecord, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);

  // Disable with bursts held on the address channel: staged records are
  // dropped, the bursts in flight finish and the ring is not idle until then
  int staged_drops = 0;
  for (int round = 0; round < 20; ++round) {
    const int ring = round % 2;
    tb.aw_pattern.kind = dma::ReadyPattern::kShortRuns;
    tb.run(500 + tb.bench().below(3000));
    tb.aw_pattern.kind = dma::ReadyPattern::kNever;
    tb.run(200);
    const uint64_t disabled = tb.ref(ring).drop_disabled;
    tb.expect_write(ring_reg(ring, KP_RING_CTRL), 0, true);
    if (tb.ref(ring).drop_disabled > disabled) ++staged_drops;
    if (!tb.ref(ring).inflight.empty()) {
      tb.expect_write(ring_reg(ring, KP_RING_SIZE), 0x800u, false);
      tb.expect_write(ring_reg(ring, KP_RING_BASE_LO), 0x0u, false);
      const uint32_t status = tb.read(ring_reg(ring, KP_RING_STATUS));
      tb.bench().check((status & KP_RING_STATUS_IDLE) == 0, "ring idle with bursts in flight");
    }
    tb.aw_pattern.kind = dma::ReadyPattern::kHalf;
    if (round % 4 == 1) {
      // Enabled again at once, before its bursts have finished
      tb.expect_write(ring_reg(ring, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
      continue;
    }
    const bool idle = tb.run_until(
        [&] { return tb.ref(ring).idle(); }, 100000);
    tb.require(idle, "ring idle after disable");
    tb.run(10);
    tb.expect_read(ring_reg(ring, KP_RING_STATUS), KP_RING_STATUS_IDLE |
                   (tb.ref(ring).full_flag ? KP_RING_STATUS_FULL : 0u), "RING_STATUS after drain");
    if (round % 4 == 2) {
      // A new layout while idle; the host starts again at 0
      tb.pause_host();
      tb.expect_write(ring_reg(ring, KP_RING_BASE_LO), 0x00300000u + 0x100000u * ring, true);
      tb.expect_write(ring_reg(ring, KP_RING_SIZE), 256u * (2 + tb.bench().below(12)), true);
      tb.expect_read(ring_reg(ring, KP_RING_HEAD), 0, "HEAD after a layout change");
      tb.consume = true;
    }
    tb.expect_write(ring_reg(ring, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
  }
  tb.require(staged_drops > 3, "staged items dropped by a disable");
  tb.require(tb.ref(kTrace).cuts_written > 0, "trace cut by a disable after some of its bursts");
  tb.aw_pattern.kind = dma::ReadyPattern::kShortRuns;
  tb.run(5000);
  tb.drain();
  tb.check_all();
  return tb.finish();
}
