// Trace ring disabled while a trace is split between a burst and staging
#include "dma_bench.h"

using dma::kRecord;
using dma::kTrace;
using dma::ring_reg;

namespace {

constexpr uint64_t kTraceBase = 0x0000200000ull;
constexpr uint32_t kTraceSize = 4096;
constexpr uint32_t kFlush = 600;
constexpr uint64_t kLimit = 20000;

// A trace of 80 samples takes six slots and one of 51 takes five
constexpr uint32_t kSixSlots = 80;
constexpr uint32_t kFiveSlots = 51;

void wait_for(dma::Testbench& tb, const std::function<bool()>& done, const char* what) {
  if (!tb.run_until(done, kLimit)) tb.bench().fatal("timed out waiting for %s", what);
}

bool trace_ring_quiet(dma::Testbench& tb) {
  return tb.traces_sent() && tb.ref(kTrace).idle();
}

// The ring starts again at offset 0 with the host's data all taken
void fresh_ring(dma::Testbench& tb) {
  tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), 0, true);
  wait_for(tb, [&] { return trace_ring_quiet(tb); }, "an idle trace ring");
  tb.pause_host();
  tb.expect_write(ring_reg(kTrace, KP_RING_BASE_LO), static_cast<uint32_t>(kTraceBase), true);
  tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
  tb.consume = true;
}

// First trace at 0x000 to 0x0BF, flushed and answered. The second follows
// at 0x0C0: its first two slots fill the 256-byte block and go out at once,
// and its last three wait in staging for the flush time-out.
void split_second_trace(dma::Testbench& tb) {
  tb.send_trace(kSixSlots);
  wait_for(tb, [&] { return trace_ring_quiet(tb) && tb.ref(kTrace).head == 0xC0u; },
           "the first trace");
  tb.expect_read(ring_reg(kTrace, KP_RING_HEAD), 0xC0u, "HEAD after the first trace");

  const uint64_t bursts = tb.stats(kTrace).bursts;
  tb.send_trace(kFiveSlots);
  wait_for(tb,
           [&] {
             const dma::RefRing& r = tb.ref(kTrace);
             return tb.traces_sent() && r.inflight.empty() && r.unissued.size() == 3 &&
                    tb.stats(kTrace).bursts == bursts + 1;
           },
           "the second trace split at 0x100");
  tb.expect_read(ring_reg(kTrace, KP_RING_HEAD), 0xC0u, "HEAD after a burst with no trace end");
}

// On a fresh ring, a split second trace with the header of a third staged
// behind it, so an open trace that no burst has reached follows the split
// one. The source then stops inside the third trace and the ring is disabled.
void split_with_open_third(dma::Testbench& tb) {
  fresh_ring(tb);
  split_second_trace(tb);
  tb.send_trace(kFiveSlots);
  wait_for(tb, [&] { return tb.ref(kTrace).unissued.size() == 4; }, "the third trace's header");
  tb.trc_paused = true;
  tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), 0, true);
}

// The next trace must go in at 0x0C0, over the cut one
void check_next_trace(dma::Testbench& tb, uint64_t drops) {
  tb.expect_read(ring_reg(kTrace, KP_RING_DROP_DISABLED), static_cast<uint32_t>(drops),
                 "DROP_DISABLED after the cut");
  tb.run(300);
  tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
  tb.send_trace(kFiveSlots);
  wait_for(tb, [&] { return trace_ring_quiet(tb); }, "the trace after the cut");
  tb.run(8);
  tb.expect_read(ring_reg(kTrace, KP_RING_HEAD), 0x160u, "HEAD after the trace over the cut one");
  tb.consume_now(kTrace);
}

}  // namespace

int main(int argc, char** argv) {
  dma::Testbench tb(argc, argv, "dma_trace_cut", 400000);
  tb.check_traces = true;
  tb.rec_percent = 10;
  tb.trc_percent = 0;
  tb.consume_gap_max = 50;

  tb.reset();
  tb.sources_on = false;
  tb.setup_ring(kRecord, 0x0000100000ull, 4096, 64);
  tb.setup_ring(kTrace, kTraceBase, kTraceSize, kFlush);
  tb.sources_on = true;

  // The second trace's last slot is staged, so only the slots in the burst
  // are cut, and the disable counts it
  split_second_trace(tb);
  tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), 0, true);
  check_next_trace(tb, 1);
  const uint64_t whole_first = tb.host_traces();

  // The open third trace is cut too and counted when its last beat arrives
  split_with_open_third(tb);
  tb.expect_read(ring_reg(kTrace, KP_RING_DROP_DISABLED), 2, "DROP_DISABLED at the disable");
  tb.trc_paused = false;
  wait_for(tb, [&] { return tb.traces_sent(); }, "the rest of the third trace");
  check_next_trace(tb, 3);
  const uint64_t whole_second = tb.host_traces() - whole_first;

  // Enabled again before the third trace's next beat, whose rest is still
  // discarded
  split_with_open_third(tb);
  tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
  tb.trc_paused = false;
  wait_for(tb, [&] { return trace_ring_quiet(tb); }, "the rest of the third trace");
  tb.expect_write(ring_reg(kTrace, KP_RING_CTRL), 0, true);
  check_next_trace(tb, 5);
  const uint64_t whole_third = tb.host_traces() - whole_first - whole_second;

  tb.drain();
  tb.check_all();
  tb.bench().check(whole_first == 2 && whole_second == 2 && whole_third == 2,
                   "host read %" PRIu64 ", %" PRIu64 " and %" PRIu64 " whole traces, expected 2 each",
                   whole_first, whole_second, whole_third);
  tb.require(tb.ref(kTrace).cuts_written == 3, "three traces cut after a burst took some slots");
  return tb.finish();
}
