// Register reads and writes, every refused shape, the page limit and writes
// to read-only registers
#include "wave_bench.h"

int main(int argc, char** argv) {
  wave::Testbench tb(argc, argv, "wave_regs", 100000);
  tb.reset();

  tb.require(tb.read(KP_WAVE_SHAPE) == 0x00100100u, "shape reset value");

  const int refused[][2] = {{0, 0},    {1025, 0}, {2047, 0}, {100, 65}, {100, 127},
                            {10, 10},  {10, 11},  {1, 1},    {64, 64},  {1024, 65}};
  for (const auto& shape : refused) {
    tb.write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(shape[0], shape[1]), true);
  }
  tb.require(tb.read(KP_WAVE_SHAPE) == 0x00100100u, "refused shapes change nothing");

  const int accepted[][2] = {{1, 0}, {1024, 64}, {65, 64}, {1024, 0}, {2, 1}};
  for (const auto& shape : accepted) {
    tb.write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(shape[0], shape[1]) | 0xFF80F800u);
    tb.require(tb.read(KP_WAVE_SHAPE) == KP_WAVE_SHAPE_WORD(shape[0], shape[1]),
               "accepted shape reads back without the other bits");
  }

  for (int c = 0; c < 16; ++c) tb.write(KP_WAVE_PRESCALE(c), 0xABCD0000u + 97u * c);
  for (int c = 0; c < 16; ++c) tb.require(tb.read(KP_WAVE_PRESCALE(c)) == 97u * c, "prescale");

  // Read-only and unnamed words ignore writes; beyond the page is refused
  tb.write(KP_WAVE_STATUS, 3);
  tb.write(KP_WAVE_SEQUENCE, 5);
  tb.write(KP_WAVE_TAKEN, 5);
  tb.write(KP_WAVE_SKIPPED, 5);
  tb.write(KP_WAVE_BASE + 0x20, 5);
  tb.write(KP_WAVE_BASE + 0xFC, 5);
  tb.require(tb.read(KP_WAVE_BASE + 0xFC) == 0, "unnamed word reads 0");
  tb.require(tb.read(KP_WAVE_SEQUENCE) == 0, "sequence unchanged");
  tb.read(KP_WAVE_BASE + 0x100, true);
  tb.write(KP_WAVE_BASE + 0xFFC, 1, true);
  tb.read(0x02000, true);
  return tb.finish();
}
