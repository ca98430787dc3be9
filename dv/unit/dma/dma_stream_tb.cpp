// Random records and traces under long AXI stalls, reordered responses and a
// host that moves TAIL at random while the head advances
#include "dma_bench.h"

int main(int argc, char** argv) {
  dma::Testbench tb(argc, argv, "dma_stream", 2000000);
  tb.aw_pattern.kind = dma::ReadyPattern::kLongRuns;
  tb.w_pattern.kind = dma::ReadyPattern::kLongRuns;
  tb.b_delay_max = 60;
  tb.rec_percent = 50;
  tb.trc_percent = 2;
  tb.consume_gap_max = 400;

  tb.reset();

  // The record ring crosses a 4 GiB line, so the address carry is exercised
  tb.setup_ring(dma::kRecord, 0x0FFFFFF800ull, 4096, 64, 1024);
  tb.setup_ring(dma::kTrace, 0xA512345600ull, 16384, 100, 4096);

  tb.run(150000);

  // Short stalls for the second half
  tb.aw_pattern.kind = dma::ReadyPattern::kShortRuns;
  tb.w_pattern.kind = dma::ReadyPattern::kHalf;
  tb.run(150000);

  tb.drain();
  tb.check_all();
  tb.require(tb.stats(dma::kRecord).wraps > 10, "record ring wraps");
  tb.require(tb.stats(dma::kTrace).wraps > 2, "trace ring wraps");
  tb.require(tb.stats(dma::kRecord).max_inflight == dma::kMaxBursts, "eight bursts in flight");
  tb.require(tb.stats(dma::kRecord).partial_bursts > 0, "flushed record bursts");
  tb.require(tb.ref(dma::kTrace).written > 100, "traces written");
  tb.require(tb.stats(dma::kRecord).tail_head_races > 0, "TAIL writes in the cycle of a response");
  return tb.finish();
}
