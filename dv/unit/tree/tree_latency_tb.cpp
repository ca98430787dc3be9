// Class latency of an eight-tree forest after close, alone and in bursts of closes
#include "tree_bench.h"

namespace {

constexpr int kLate = 2;
constexpr int kMaxK = 5;
constexpr int kMaxBurst = 16;

// Every tree is a chain of k tests on a feature that is final only at close
kp::ForestBank chain_forest(int k) {
  kp::ForestBank bank{};
  bank.trees = kp::kNumTrees;
  bank.neutron_thr = 8;
  bank.gamma_thr = -8;
  for (int tree = 0; tree < kp::kNumTrees; ++tree)
    for (int node = 0; node < k; ++node) {
      const uint16_t next = node + 1 < k ? kp::child_node(node + 1) : kp::child_leaf(1);
      bank.node[tree][node] = kp::node_threshold(kLate, -1000, next, kp::child_leaf(-1));
    }
  return bank;
}

// Latency bound for c closes in one cycle with k tests after close. Each
// evaluator holds 2c contexts, and its barrel takes them five at a time.
uint64_t latency_bound(int closes, int k) {
  const int contexts = 2 * closes;
  const int waves = (contexts + 4) / 5;
  return uint64_t(8 + contexts + 5 * (k - 1) * waves);
}

}  // namespace

int main(int argc, char** argv) {
  tree::TreeBench tb(argc, argv, "tree_latency", 40000);
  int32_t features[tree::kFeatures] = {100, 50, 0, 7, 7, 300, 4, 20};
  uint64_t measured[kMaxBurst + 1][kMaxK + 1] = {};

  for (int k = 1; k <= kMaxK; ++k) {
    tb.load_bank(tb.active ^ 1, chain_forest(k));
    tb.swap();
    tb.idle(int(tree::kTriggerLag));
    for (int closes = 1; closes <= kMaxBurst; ++closes) {
      // Triggers on distinct channels, parked well before the close
      for (int i = 0; i < closes; ++i) {
        tb.trigger(2 * i, features);
        tb.finalize(2 * i, uint8_t(0xFF & ~(1u << kLate)));
        tb.step();
      }
      tb.idle(30);
      for (int i = 0; i < closes; ++i) {
        tb.finalize(2 * i, uint8_t(1u << kLate));
        tb.close(2 * i, false);
      }
      tb.step();
      while (true) {
        bool all = true;
        for (int i = 0; i < closes; ++i) all &= tb.slots[2 * i].done;
        if (all) break;
        tb.step();
      }
      uint64_t worst = 0;
      for (int i = 0; i < closes; ++i) {
        const tree::Slot& slot = tb.slots[2 * i];
        worst = std::max(worst, slot.done_cycle - slot.close_cycle);
        tb.release(2 * i);
      }
      tb.step();
      measured[closes][k] = worst;
      tb.bench.check(worst <= latency_bound(closes, k), "%d closes, k = %d: %" PRIu64
                     " cycles, bound %" PRIu64, closes, k, worst, latency_bound(closes, k));
    }
  }

  // Event alone: the plan's 5 + 5k after close, so 7 + 5k after the gate end
  for (int k = 1; k <= kMaxK; ++k)
    tb.bench.check(measured[1][k] == uint64_t(5 + 5 * k), "alone, k = %d: %" PRIu64 " cycles",
                   k, measured[1][k]);

  std::printf("closes | k=1 k=2 k=3 k=4 k=5 (cycles from close to done)\n");
  for (int closes = 1; closes <= kMaxBurst; ++closes) {
    std::printf("%6d |", closes);
    for (int k = 1; k <= kMaxK; ++k) std::printf(" %3" PRIu64, measured[closes][k]);
    std::printf("\n");
  }
  return tb.bench.finish();
}
