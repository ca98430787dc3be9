// Trace ring disabled and enabled again at random moments, with traces staged
// and in flight, and every trace the host reads checked against the one sent
#include "dma_bench.h"

using dma::kRecord;
using dma::kTrace;
using dma::ring_reg;

namespace {

// Ring states a disable is aimed at
enum Target { kAnyMoment, kSplitStaged, kSplitOpen, kOpenAfterSplit, kTargets };

const char* const kTargetNames[kTargets] = {
    "a disable at a random moment",
    "a disable with a split trace whose last slot is staged",
    "a disable with a split trace still arriving",
    "a disable with an open trace behind a split one",
};

bool reached(const dma::RefRing& r, Target target) {
  switch (target) {
    case kAnyMoment:
      return true;
    case kSplitStaged:
      return r.split && !(r.open && r.split_item == r.item);
    case kSplitOpen:
      return r.split && r.open && r.split_item == r.item;
    case kOpenAfterSplit:
      return r.split && r.open && r.split_item != r.item;
    default:
      return false;
  }
}

}  // namespace

int main(int argc, char** argv) {
  dma::Testbench tb(argc, argv, "dma_trace_toggle", 4000000);
  tb.check_traces = true;
  tb.aw_pattern.kind = dma::ReadyPattern::kShortRuns;
  tb.w_pattern.kind = dma::ReadyPattern::kHalf;
  tb.b_delay_max = 40;
  tb.rec_percent = 30;
  tb.trc_percent = 20;
  tb.trc_samples_max = 120;
  tb.consume_gap_max = 30;

  tb.reset();
  tb.sources_on = false;
  tb.setup_ring(kRecord, 0x0000100000ull, 4096, 64);
  tb.setup_ring(kTrace, 0x0000200000ull, 8192, 200);
  tb.sources_on = true;

  uint64_t hits[kTargets] = {};
  uint64_t back_to_back = 0;
  for (int round = 0; round < 300; ++round) {
    // Flush time-outs from a single cycle to longer than a trace takes
    if (round % 10 == 0) {
      const uint32_t flush = 1 + static_cast<uint32_t>(tb.bench().below(400));
      tb.expect_write(ring_reg(kTrace, KP_RING_FLUSH_TIMEOUT), flush, true);
    }

    tb.run(tb.bench().below(400));
    const Target target = static_cast<Target>(tb.bench().below(kTargets));
    if (!tb.run_until([&] { return reached(tb.ref(kTrace), target); }, 3000)) continue;

    // Sometimes the source stops inside the trace, so the enable can come
    // before its next beat
    const bool pause = tb.bench().chance(30);
    tb.trc_paused = pause;
    ++hits[target];
    tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), 0, true);
    if (tb.bench().chance(25)) {
      ++back_to_back;
    } else {
      tb.run(tb.bench().below(300));
    }
    tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
    tb.run(tb.bench().below(20));
    tb.trc_paused = false;
  }

  tb.run(5000);
  tb.drain();
  tb.check_all();
  std::printf("trace ring: %" PRIu64 " traces read whole, %" PRIu64 " cut after a burst\n",
              tb.host_traces(), tb.ref(kTrace).cuts_written);
  for (int target = 0; target < kTargets; ++target) {
    std::printf("%s: %" PRIu64 "\n", kTargetNames[target], hits[target]);
    tb.require(hits[target] >= 10, kTargetNames[target]);
  }
  tb.require(back_to_back >= 10, "a disable and enable back to back");
  tb.require(tb.ref(kTrace).cuts_written >= 50, "traces cut after a burst took some slots");
  tb.require(tb.host_traces() >= 500, "traces read by the host");
  return tb.finish();
}
