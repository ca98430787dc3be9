// Sustained record rate with the AXI slave always ready and ready half the time
#include "dma_bench.h"

using dma::kRecord;

namespace {

// Records written per cycle over a window, with the stream always offering
double measure(dma::Testbench& tb, uint64_t cycles) {
  const uint64_t written = tb.ref(kRecord).written;
  tb.run(cycles);
  return static_cast<double>(tb.ref(kRecord).written - written) / static_cast<double>(cycles);
}

}  // namespace

int main(int argc, char** argv) {
  dma::Testbench tb(argc, argv, "dma_rate", 1000000);
  tb.b_delay_max = 16;
  tb.rec_percent = 100;
  tb.consume_gap_max = 50;

  tb.reset();
  tb.sources_on = false;
  tb.setup_ring(kRecord, 0x0000C00000ull, 1u << 20, 256, 0);
  tb.sources_on = true;

  // Two beats a record, so one record every second cycle at most
  tb.run(2000);
  const double full_rate = measure(tb, 50000);
  tb.aw_pattern.kind = dma::ReadyPattern::kHalf;
  tb.w_pattern.kind = dma::ReadyPattern::kHalf;
  tb.run(2000);
  const double half_rate = measure(tb, 50000);
  // The interconnect stalls address and data together, as in use case 1
  tb.aw_pattern.kind = dma::ReadyPattern::kLongRuns;
  tb.w_follows_aw = true;
  tb.run(2000);
  const double run_rate = measure(tb, 400000);

  // With the address channel stalled the staging buffer holds two bursts
  tb.drain();
  tb.aw_pattern.kind = dma::ReadyPattern::kNever;
  const uint64_t offered = tb.ref(kRecord).offered;
  tb.sources_on = true;
  tb.run(2000);
  tb.sources_on = false;
  const uint64_t staged = tb.ref(kRecord).offered - offered;
  tb.bench().check(staged == 16, "%" PRIu64 " records taken with the address channel stalled, "
                   "expected 16", staged);
  tb.aw_pattern.kind = dma::ReadyPattern::kAlways;

  std::printf("records per cycle: %.3f with AXI ready, %.3f at random half ready, %.3f with "
              "ready in runs of up to 1,000 cycles\n",
              full_rate, half_rate, run_rate);
  tb.bench().check(full_rate >= 0.49, "record rate %.3f with AXI ready, expected 0.5", full_rate);
  tb.bench().check(half_rate >= 0.24, "record rate %.3f at half ready, expected 0.25", half_rate);
  tb.bench().check(run_rate >= 0.23, "record rate %.3f with ready in runs, expected near 0.25",
                   run_rate);
  tb.require(tb.ref(kRecord).drop_full == 0, "no full drops with a fast host");
  tb.drain();
  tb.check_all();
  return tb.finish();
}
