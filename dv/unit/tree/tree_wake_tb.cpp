// Final bits landing at every stage offset of parked contexts, and early firing
#include "tree_bench.h"

namespace {

constexpr int kFirst = 0;
constexpr int kNumerator = 1;
constexpr int kDenominator = 2;

// Root on the first feature, then a ratio of two others
kp::ForestBank two_level_forest() {
  kp::ForestBank bank{};
  bank.trees = kp::kNumTrees;
  bank.neutron_thr = 6;
  bank.gamma_thr = -6;
  for (int tree = 0; tree < kp::kNumTrees; ++tree) {
    const int sign = tree % 2 ? 1 : -1;
    bank.node[tree][0] =
        kp::node_threshold(kFirst, 100 * tree, kp::child_node(1), kp::child_leaf(-sign));
    bank.node[tree][1] = kp::node_ratio(kNumerator, kDenominator, uint16_t(3 + tree), 5,
                                        kp::child_leaf(2), kp::child_leaf(-2));
  }
  return bank;
}

// Every tree reads only the first feature
kp::ForestBank one_level_forest() {
  kp::ForestBank bank{};
  bank.trees = kp::kNumTrees;
  bank.neutron_thr = 1;
  bank.gamma_thr = -1;
  for (int tree = 0; tree < kp::kNumTrees; ++tree)
    bank.node[tree][0] =
        kp::node_threshold(kFirst, 50 * tree, kp::child_leaf(1), kp::child_leaf(-1));
  return bank;
}

}  // namespace

int main(int argc, char** argv) {
  tree::TreeBench tb(argc, argv, "tree_wake", 200000);
  int32_t features[tree::kFeatures] = {350, 40, 50, 1, 1, 1, 1, 1};
  const uint8_t first = 1u << kFirst;
  const uint8_t others = uint8_t(~first);

  // Two slots a cycle apart; the first feature of each lands d cycles after its
  // trigger and the rest e cycles later, with the close
  tb.load_bank(1, two_level_forest());
  tb.swap();
  tb.idle(int(tree::kTriggerLag));
  int runs = 0;
  for (int d = 0; d < 16; ++d)
    for (int e = 0; e < 10; ++e) {
      features[kNumerator] = 30 + 7 * d;
      features[kDenominator] = e == 3 ? 0 : 50 + e;
      const int slots[2] = {4, 9};
      for (int cycle = 0; cycle <= d + e + 1; ++cycle) {
        for (int i = 0; i < 2; ++i) {
          const int offset = cycle - i;
          if (offset == 0) tb.trigger(slots[i], features);
          if (offset >= d) tb.finalize(slots[i], first);
          if (offset == d + e) {
            tb.finalize(slots[i], others);
            tb.close(slots[i], false);
          }
        }
        tb.step();
      }
      while (!tb.slots[slots[0]].done || !tb.slots[slots[1]].done) tb.step();
      for (int slot : slots) {
        const uint64_t latency = tb.slots[slot].done_cycle - tb.slots[slot].close_cycle;
        tb.bench.check(latency <= 19, "d %d e %d slot %d: %" PRIu64 " cycles after close", d, e,
                       slot, latency);
        tb.release(slot);
      }
      tb.step();
      ++runs;
    }

  // A forest on a feature that is final long before close ends before close
  tb.load_bank(0, one_level_forest());
  tb.swap();
  tb.idle(int(tree::kTriggerLag));
  for (int d = 0; d < 12; ++d) {
    features[kFirst] = 60 * d;
    tb.trigger(3, features);
    tb.step();
    tb.idle(d);
    tb.finalize(3, first);
    tb.step();
    const uint64_t final_cycle = tb.bench.cycle() - 1;
    tb.idle(40);
    tb.bench.check(tb.slots[3].done, "d %d: not done 40 cycles after its only feature", d);
    tb.bench.check(tb.slots[3].done_cycle - final_cycle <= 12,
                   "d %d: done %" PRIu64 " cycles after the feature", d,
                   tb.slots[3].done_cycle - final_cycle);
    tb.finalize(3, others);
    tb.close(3, false);
    tb.step();
    tb.release(3);
    tb.step();
  }
  std::printf("tree_wake: %d runs of parked contexts\n", runs);
  return tb.bench.finish();
}
