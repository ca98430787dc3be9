// Prescale counts of 0, 1, 2, 3 and 65,535, a prescale write at the edge of a
// trigger, and a shape write at the decision edge of a trigger
#include "wave_bench.h"

int main(int argc, char** argv) {
  wave::Testbench tb(argc, argv, "wave_prescale", 2000000);
  tb.settings.release_min = 20;
  tb.settings.release_max = 40;
  tb.reset();
  tb.select(0x001F);
  tb.write_shape(8, 2);
  tb.write(KP_WAVE_PRESCALE(0), 0);
  tb.write(KP_WAVE_PRESCALE(1), 1);
  tb.write(KP_WAVE_PRESCALE(2), 2);
  tb.write(KP_WAVE_PRESCALE(3), 3);
  tb.write(KP_WAVE_PRESCALE(4), 65535);

  // One channel at a time, far enough apart that an engine is always free
  for (int round = 0; round < 12; ++round) {
    for (int c = 0; c < 6; ++c) {
      tb.trigger(c);
      tb.run(1);
      tb.drain();
    }
  }
  tb.read(KP_WAVE_TAKEN);
  // 12 each for N = 0 and 1, 6 for N = 2, 4 for N = 3, 1 for N = 65,535, 0 unselected
  tb.require(tb.model.taken() == 12 + 12 + 6 + 4 + 1, "prescaled trace count");
  tb.require(tb.stats.traces == tb.model.taken(), "every taken trace sent");

  // Write the prescale of channel 3 at the edge that samples its trigger
  int corner = 0;
  for (int offset = 0; offset < 3; ++offset) {
    tb.start_access(true, KP_WAVE_PRESCALE(3), 3);
    tb.step();
    tb.trigger(3);
    const bool completes = tb.access_busy();
    tb.step();
    corner += completes && !tb.access_busy();
    tb.drain();
    tb.trigger(3);
    tb.run(1);
    tb.drain();
  }
  tb.require(corner == 3, "prescale write at the trigger edge");

  // Write the shape at the decision edge: the trace keeps the old shape
  const size_t before = tb.stats.shapes.size();
  tb.trigger(0);
  tb.start_access(true, KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(33, 5));
  tb.step();
  tb.step();
  tb.drain();
  tb.require(tb.stats.shapes.size() == before + 1 && tb.stats.shapes.back().first == 8,
             "shape write at the decision edge");
  return tb.finish();
}
