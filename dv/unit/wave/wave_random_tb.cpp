// Triggers on every channel at random, random prescales, selection commits and
// shapes, register reads, and a trace sink that is ready half the time
#include "wave_bench.h"

int main(int argc, char** argv) {
  wave::Testbench tb(argc, argv, "wave_random", 3000000);
  tb.settings.trigger_per_mille = 4;
  tb.settings.take_per_mille = 2;
  tb.settings.ready = wave::Ready::kHalf;
  tb.reset();
  tb.select(0x5A5A);

  const uint32_t reads[] = {KP_WAVE_SHAPE, KP_WAVE_STATUS, KP_WAVE_SEQUENCE, KP_WAVE_TAKEN,
                            KP_WAVE_SKIPPED};
  for (int round = 0; round < 400; ++round) {
    tb.run(200 + tb.below(1200));
    switch (tb.below(6)) {
      case 0: {
        const int length = 1 + static_cast<int>(tb.below(KP_WAVE_MAX_LENGTH));
        const int pre = static_cast<int>(tb.below(std::min(length, 65)));
        tb.write_shape(length, pre);
        break;
      }
      case 1:
        tb.write(KP_WAVE_PRESCALE(tb.below(16)), static_cast<uint32_t>(tb.below(5)));
        break;
      default:
        tb.read(reads[tb.below(5)]);
        tb.read(KP_WAVE_PRESCALE(tb.below(16)));
        break;
    }
  }
  tb.drain(200000);
  tb.read(KP_WAVE_TAKEN);
  tb.read(KP_WAVE_SKIPPED);

  tb.require(tb.stats.traces > 300, "traces sent");
  tb.require(tb.model.skipped() > 100, "candidates skipped with both engines busy");
  tb.require(tb.stats.stalled_beats > 1000, "beats held by the sink");
  tb.require(tb.stats.gap_samples_in_traces > 0, "invalid samples inside traces");
  return tb.finish();
}
