// Long runs of a sink that is not ready, so that both engines wait with full
// buffers and candidates are skipped, then a sink that is always ready
#include "wave_bench.h"

int main(int argc, char** argv) {
  wave::Testbench tb(argc, argv, "wave_backpressure", 3000000);
  tb.settings.trigger_per_mille = 2;
  tb.settings.ready = wave::Ready::kLongRuns;
  tb.reset();
  tb.select(0xFFFF);
  tb.write_shape(1024, 64);
  tb.run(200000);
  tb.write_shape(40, 8);
  tb.run(200000);
  const uint64_t skipped_slow = tb.model.skipped();
  const uint64_t traces_slow = tb.stats.traces;

  tb.settings.ready = wave::Ready::kAlways;
  tb.settings.trigger_per_mille = 1;
  tb.write_shape(1, 0);
  tb.run(200000);
  tb.drain(100000);
  tb.read(KP_WAVE_SKIPPED);

  tb.require(skipped_slow > 1000, "skips while the sink stalls");
  tb.require(traces_slow > 100, "traces through a stalling sink");
  tb.require(tb.stats.stalled_beats > 100000, "beats held by the sink");
  tb.require(tb.stats.traces - traces_slow > 1500, "one-sample traces back to back");
  return tb.finish();
}
