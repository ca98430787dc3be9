// kp_sync: two cycles from input to output, zero out of reset
#include "Vdut.h"
#include "kp_tb.h"

namespace {

constexpr int kWidth = TB_WIDTH;
constexpr int kCycles = 5000;

}  // namespace

int main(int argc, char** argv) {
  kp::Bench<Vdut> bench(argc, argv, "sync", kCycles + 100);
  Vdut& dut = *bench.dut;

  uint32_t previous_input = 0;
  int reset_left = 3;
  int since_reset = 0;

  for (int step = 0; step < kCycles; ++step) {
    if (bench.chance(1)) reset_left = 1 + static_cast<int>(bench.below(3));
    const bool reset = reset_left > 0;
    const uint32_t input = static_cast<uint32_t>(bench.random_bits(kWidth)[0]);

    dut.rst_n = !reset;
    dut.async_in = input;
    bench.tick();

    if (reset) {
      --reset_left;
      since_reset = 0;
      bench.check(dut.sync_out == 0, "sync_out %u in reset", dut.sync_out);
    } else {
      ++since_reset;
      const uint32_t expected = since_reset >= 2 ? previous_input : 0;
      bench.check(dut.sync_out == expected, "sync_out %u, expected %u", dut.sync_out, expected);
    }
    previous_input = input;
  }

  return bench.finish();
}
