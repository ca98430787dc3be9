// Reset in mid-capture and in mid-drain, an access in the first cycle after
// reset, and a trace right after reset whose first samples predate it
#include "wave_bench.h"

int main(int argc, char** argv) {
  wave::Testbench tb(argc, argv, "wave_reset", 400000);
  tb.reset();
  tb.select(0xFFFF);
  tb.write_shape(1024, 64);
  tb.run(300);

  // Mid-capture: both engines hold a trace
  tb.trigger(1);
  tb.trigger(9);
  tb.run(400);
  tb.require(tb.status() == 2, "both engines capturing before reset");
  tb.reset(3);
  tb.require(tb.read(KP_WAVE_SHAPE) == 0x00100100u, "access in the first cycle after reset");
  tb.require(tb.status() == 0, "engines free after reset");
  tb.require(tb.read(KP_WAVE_TAKEN) == 0, "counters clear after reset");

  // Mid-drain: the sink stalls after some beats
  tb.select(0xFFFF);
  tb.write_shape(1024, 0);
  tb.settings.ready = wave::Ready::kHalf;
  tb.trigger(4);
  tb.run(1300);
  tb.settings.ready = wave::Ready::kAlways;
  tb.require(tb.dut->m_trc_valid, "trace draining before reset");
  tb.reset(1);
  tb.run(2000);
  tb.require(tb.stats.traces == 0, "no trace sent after a reset in mid-drain");

  // First cycle after reset, then a trigger whose pre-trigger samples predate reset
  tb.run(500);
  tb.reset(2);
  tb.require(tb.read(KP_WAVE_SEQUENCE) == 0, "access in the first cycle after a second reset");
  tb.select(0x0004);
  tb.write_shape(100, 64);
  tb.trigger(2);
  tb.run(1);
  tb.drain();
  tb.require(tb.stats.traces == 1, "trace after reset");
  tb.require(tb.stats.pre_reset_samples > 0, "samples before reset captured as zero");
  return tb.finish();
}
