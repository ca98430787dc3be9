// Traces of 1, 64, 1,000 and 1,024 samples with 0 and 64 samples before the
// trigger, one channel at a time and then two channels at one edge
#include "wave_bench.h"

int main(int argc, char** argv) {
  wave::Testbench tb(argc, argv, "wave_shapes", 400000);
  tb.reset();
  tb.select(0xFFFF);

  const int shapes[][2] = {{1, 0},   {64, 0},   {64, 63},   {65, 64},   {1000, 0},
                           {1000, 64}, {1024, 0}, {1024, 64}, {17, 16}, {16, 0}};
  int channel = 0;
  for (const auto& shape : shapes) {
    tb.write_shape(shape[0], shape[1]);
    tb.trigger(channel);
    tb.run(1);
    tb.drain();
    tb.trigger(channel);
    tb.trigger((channel + 5) % 16);
    tb.run(1);
    tb.drain();
    channel = (channel + 3) % 16;
  }

  for (const auto& shape : shapes) {
    int seen = 0;
    for (const auto& got : tb.stats.shapes) seen += got.first == shape[0] && got.second == shape[1];
    tb.require(seen == 3, "three traces of every shape");
  }
  tb.require(tb.stats.gap_samples_in_traces > 0, "invalid samples inside traces");
  tb.require(tb.stats.fastest_traces > 0, "traces sent at the full rate of an engine");
  return tb.finish();
}
