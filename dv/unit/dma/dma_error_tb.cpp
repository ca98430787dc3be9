// Error responses with bursts in flight, the restart rules after them, and
// write responses that match no burst
#include "dma_bench.h"

using dma::kRecord;
using dma::kTrace;
using dma::ring_reg;

namespace {

// What software does after an error: wait for the bursts in flight, then
// enable the ring again
void recover(dma::Testbench& tb, int ring) {
  const uint32_t status = tb.read(ring_reg(ring, KP_RING_STATUS));
  if ((status & KP_RING_STATUS_STOPPED) == 0) return;
  tb.reg(true, ring_reg(ring, KP_RING_CTRL), KP_RING_CTRL_ENABLE);
}

// One error on a ring with several bursts behind it
void directed_error(dma::Testbench& tb, int ring, int resp) {
  const uint64_t errors = tb.ref(ring).errors;
  tb.inject_error(ring, resp);
  const bool stopped = tb.run_until([&] { return tb.ref(ring).errors > errors; }, 200000);
  tb.require(stopped, "ring stopped by an error response");
  // Responses are held so that the refusal cannot race the last one
  tb.hold_responses = true;
  tb.expect_read(ring_reg(ring, KP_RING_CTRL), 0, "RING_CTRL after an error");
  if (!tb.ref(ring).inflight.empty()) {
    tb.expect_write(ring_reg(ring, KP_RING_CTRL), KP_RING_CTRL_ENABLE, false);
  }
  const uint32_t status = tb.read(ring_reg(ring, KP_RING_STATUS));
  tb.bench().check((status & KP_RING_STATUS_STOPPED) != 0, "STOPPED not set");
  tb.bench().check(KP_RING_STATUS_INFLIGHT(status) == tb.ref(ring).inflight.size(),
                   "RING_STATUS shows %u bursts in flight, expected %zu",
                   KP_RING_STATUS_INFLIGHT(status), tb.ref(ring).inflight.size());
  tb.hold_responses = false;
  tb.run_until([&] { return tb.ref(ring).inflight.empty(); }, 200000);
  tb.run(4);
  const uint32_t err_lo = tb.read(ring_reg(ring, KP_RING_ERR_ADDR_LO));
  const uint32_t head = tb.read(ring_reg(ring, KP_RING_HEAD));
  // The head stays at the end of the last whole item, which for records is
  // the failed burst and for traces may lie before it
  if (ring == kRecord) {
    tb.bench().check(err_lo == static_cast<uint32_t>(tb.ref(ring).base + head),
                     "ERR_ADDR 0x%08x is not the head 0x%x", err_lo, head);
  } else {
    tb.bench().check(head == tb.ref(ring).head, "HEAD 0x%x, reference 0x%x", head, tb.ref(ring).head);
  }
  tb.expect_write(ring_reg(ring, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
  const uint32_t restarted = tb.read(ring_reg(ring, KP_RING_STATUS));
  tb.bench().check((restarted & KP_RING_STATUS_STOPPED) == 0, "STOPPED still set after restart");
}

}  // namespace

int main(int argc, char** argv) {
  dma::Testbench tb(argc, argv, "dma_error", 3000000);
  tb.b_delay_max = 300;
  tb.rec_percent = 90;
  tb.trc_percent = 20;
  tb.consume_gap_max = 100;

  tb.reset();
  tb.sources_on = false;

  // Stray responses on an idle block
  tb.inject_stray(0);
  tb.inject_stray(1);
  tb.inject_stray(9);
  tb.run(20);
  tb.expect_read(KP_DMA_PROTOCOL_ERRORS, 3, "DMA_PROTOCOL_ERRORS");

  tb.setup_ring(kRecord, 0x3300000000ull, 8192, 30, 2048);
  tb.setup_ring(kTrace, 0x3400000000ull, 8192, 30, 0);
  tb.sources_on = true;

  // Slow responses keep several bursts behind each error
  for (int round = 0; round < 6; ++round) {
    tb.run(2000);
    const int ring = round % 2;
    directed_error(tb, ring, round % 3 == 0 ? dma::kRespDecerr : dma::kRespSlverr);
  }
  tb.require(tb.stats(kRecord).later_bursts_at_error >= 3, "record bursts behind an error");
  tb.require(tb.stats(kTrace).later_bursts_at_error >= 2, "trace bursts behind an error");
  tb.drain();
  tb.check_all();

  // Random errors and strays under stalls, with software restarting rings
  tb.aw_pattern.kind = dma::ReadyPattern::kShortRuns;
  tb.w_pattern.kind = dma::ReadyPattern::kLongRuns;
  tb.b_delay_max = 80;
  tb.error_percent = 3;
  tb.stray_percent = 1;
  tb.sources_on = true;
  for (int slice = 0; slice < 400; ++slice) {
    tb.run(500);
    recover(tb, kRecord);
    recover(tb, kTrace);
  }
  tb.error_percent = 0;
  tb.stray_percent = 0;
  tb.drain();
  for (int ring = 0; ring < dma::kRings; ++ring) {
    if (tb.ref(ring).stopped) tb.expect_write(ring_reg(ring, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
  }
  tb.drain();
  tb.require(tb.ref(kRecord).errors > 20, "record ring errors");
  tb.require(tb.ref(kTrace).errors > 5, "trace ring errors");
  tb.require(tb.protocol_errors() > 20, "stray responses");
  tb.check_all();
  tb.require(tb.ref(kTrace).cuts_written > 5, "traces cut by an error after some of their bursts");
  return tb.finish();
}
