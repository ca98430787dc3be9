// kp_dma_counter: a count two cycles after its increment, saturating at 0xFFFFFFFF
#include <algorithm>

#include "Vdut.h"
#include "kp_tb.h"

namespace {

constexpr int kIncWidth = TB_INC_W;
constexpr uint32_t kIncMax = (1u << kIncWidth) - 1u;
constexpr uint64_t kCountMax = 0xFFFFFFFFull;
constexpr int kRandomCycles = 20000;
constexpr int kHeldCycles = 1000;

// The counter as the register pages describe it, with its two-cycle lag
struct Counter {
  uint32_t pending = 0;
  uint64_t count = 0;

  void reset() {
    pending = 0;
    count = 0;
  }
  void step(uint32_t inc) {
    count = std::min(count + pending, kCountMax);
    pending = inc;
  }
};

}  // namespace

int main(int argc, char** argv) {
  const uint64_t saturate_cycles = (kCountMax / kIncMax) + kHeldCycles;
  kp::Bench<Vdut> bench(argc, argv, "dma_counter", kRandomCycles + saturate_cycles + 100);
  Vdut& dut = *bench.dut;
  Counter model;

  auto step = [&](bool reset, uint32_t inc) {
    dut.rst_n = !reset;
    dut.inc = inc;
    bench.tick();
    if (reset) {
      model.reset();
    } else {
      model.step(inc);
    }
    bench.check(dut.count == model.count, "count %u, expected %llu", dut.count,
                static_cast<unsigned long long>(model.count));
  };

  // Random increments and resets
  for (int cycle = 0; cycle < 3; ++cycle) step(true, 0);
  for (int cycle = 0; cycle < kRandomCycles; ++cycle) {
    step(bench.chance(1), static_cast<uint32_t>(bench.below(kIncMax + 1)));
  }

  // The largest increment every cycle, through the top and held there
  for (int cycle = 0; cycle < 3; ++cycle) step(true, 0);
  uint64_t held = 0;
  while (held < kHeldCycles) {
    step(false, kIncMax);
    if (model.count == kCountMax) ++held;
  }
  bench.check(dut.count == kCountMax, "count %u did not stay at the top", dut.count);

  return bench.finish();
}
