// Flush timeout: a partial burst leaves exactly FLUSH_TIMEOUT cycles after its
// first record when nothing else holds it back
#include "dma_bench.h"

using dma::kRecord;
using dma::ring_reg;

int main(int argc, char** argv) {
  dma::Testbench tb(argc, argv, "dma_flush", 2000000);
  tb.b_delay_max = 2;
  tb.consume = false;

  tb.reset();
  tb.sources_on = false;
  tb.setup_ring(kRecord, 0x0000800000ull, 16u << 20, 256, 0);

  const uint32_t timeouts[] = {0, 1, 2, 3, 7, 64, 700};
  for (const uint32_t timeout : timeouts) {
    tb.expect_write(ring_reg(kRecord, KP_RING_FLUSH_TIMEOUT), timeout, true);
    const uint64_t expected = timeout == 0 ? 1 : timeout;
    for (const unsigned percent : {1u, 10u, 60u}) {
      tb.clear_stats();
      tb.rec_percent = percent;
      tb.sources_on = true;
      tb.run(20000);
      tb.drain();
      const dma::Testbench::Stats& stats = tb.stats(kRecord);
      tb.require(stats.partial_bursts > 0 || percent == 60, "partial bursts");
      if (stats.partial_bursts == 0) continue;
      // The reference checks the lower bound of every burst. At the lowest
      // rate bursts seldom meet, and the address register takes a burst
      // every second cycle at most.
      std::printf("timeout %u, rate %u%%: %" PRIu64 " partial bursts after %" PRIu64 " to %" PRIu64
                  " cycles\n", timeout, percent, stats.partial_bursts, stats.flush_latency_min,
                  stats.flush_latency_max);
      if (percent == 1) {
        tb.bench().check(stats.flush_latency_min == expected &&
                             stats.flush_latency_max <= expected + 2,
                         "timeout %u: partial bursts left after %" PRIu64 " to %" PRIu64 " cycles",
                         timeout, stats.flush_latency_min, stats.flush_latency_max);
      }
    }
  }
  tb.consume_now(kRecord);
  tb.check_all();
  return tb.finish();
}
