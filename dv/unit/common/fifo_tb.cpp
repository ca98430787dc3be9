// kp_fifo against a C++ queue, with back-pressure and resets in mid-traffic
#include <deque>

#include "Vdut.h"
#include "kp_tb.h"

namespace {

constexpr int kDepth = TB_DEPTH;
constexpr int kWidth = TB_WIDTH;
constexpr int kCycles = 60000;

struct Phase {
  unsigned push_percent;
  unsigned pop_percent;
};

// Filling, draining, balanced and stalled traffic
constexpr Phase kPhases[] = {{90, 20}, {20, 90}, {60, 60}, {100, 100}, {100, 0}, {0, 100}};

}  // namespace

int main(int argc, char** argv) {
  kp::Bench<Vdut> bench(argc, argv, "fifo", kCycles + 100);
  Vdut& dut = *bench.dut;

  std::deque<kp::Bits> model;
  Phase phase = kPhases[0];
  int reset_cycles = 4;
  bool previous_reset = false;
  int times_full = 0;
  int times_empty = 0;
  int both_ways = 0;
  int resets = 0;

  for (int step = 0; step < kCycles; ++step) {
    if (step % 500 == 0) phase = kPhases[bench.below(sizeof kPhases / sizeof kPhases[0])];
    if (step > 0 && bench.chance(1) && bench.chance(20)) reset_cycles = 1 + bench.below(4);

    const bool in_reset = reset_cycles > 0;
    // Always offer a word in the first cycle after a reset
    const bool valid = (previous_reset && !in_reset) || bench.chance(phase.push_percent);
    const bool ready = bench.chance(phase.pop_percent);
    const kp::Bits data = bench.random_bits(kWidth);

    dut.rst_n = !in_reset;
    dut.s_valid = valid;
    kp::put(dut.s_data, data);
    dut.m_ready = ready;
    bench.settle();

    // Outputs against the queue, once the first reset edge has passed
    if (step > 0) {
      const int size = static_cast<int>(model.size());
      bench.check(dut.count == static_cast<unsigned>(size), "count %u, expected %d", dut.count,
                  size);
      bench.check(dut.full == (size == kDepth), "full %u at %d words", dut.full, size);
      bench.check(dut.empty == (size == 0), "empty %u at %d words", dut.empty, size);
      bench.check(dut.m_valid == (size != 0), "m_valid %u at %d words", dut.m_valid, size);
      // s_ready stays low from the first reset edge through the first cycle after reset
      const bool ready_expected = size < kDepth && !previous_reset;
      bench.check(dut.s_ready == ready_expected, "s_ready %u, expected %u", dut.s_ready,
                  ready_expected);
      if (size != 0 && dut.m_valid) {
        const kp::Bits head = kp::get(dut.m_data, kWidth);
        bench.check(head == model.front(), "m_data %s, expected %s", kp::hex(head).c_str(),
                    kp::hex(model.front()).c_str());
      }
      times_full += size == kDepth;
      times_empty += size == 0;
    }

    // Transfers at this edge
    const bool push = dut.s_valid && dut.s_ready;
    const bool pop = dut.m_valid && dut.m_ready;
    both_ways += push && pop;
    bench.tick();

    previous_reset = in_reset;
    if (in_reset) {
      model.clear();
      --reset_cycles;
      resets += reset_cycles == 0;
      continue;
    }
    if (pop) model.pop_front();
    if (push) model.push_back(data);
  }

  bench.check(times_full > 100, "full only %d times", times_full);
  bench.check(times_empty > 100, "empty only %d times", times_empty);
  bench.check(both_ways > 1000, "push with pop only %d times", both_ways);
  bench.check(resets > 5, "only %d resets", resets);
  return bench.finish();
}
