// Depth limit: trees that end at, just before and just past five tests
#include "tree_bench.h"

namespace {

// A chain of tests on the always-true path that ends in the given word
kp::ForestBank chain(int tests, uint64_t last) {
  kp::ForestBank bank{};
  bank.trees = 2;
  bank.neutron_thr = 1;
  bank.gamma_thr = -1;
  for (int tree = 0; tree < bank.trees; ++tree) {
    for (int node = 0; node < tests; ++node)
      bank.node[tree][node] =
          kp::node_threshold(tree, INT32_MIN, kp::child_node(node + 1), kp::child_leaf(-9));
    bank.node[tree][tests] = last;
  }
  return bank;
}

struct Case {
  const char* name;
  int tests;
  uint64_t last;
};

}  // namespace

int main(int argc, char** argv) {
  tree::TreeBench tb(argc, argv, "tree_overrun", 100000);
  int32_t features[tree::kFeatures] = {5, 5, 5, 5, 5, 5, 5, 0};
  const uint64_t leaf = kp::node_leaf(kp::child_leaf(3));
  const uint64_t test = kp::node_threshold(2, 0, kp::child_leaf(4), kp::child_leaf(-4));
  const uint64_t ratio_reject = kp::node_ratio(3, 7, 1, 1, kp::child_leaf(4), kp::child_leaf(-4));
  const Case cases[] = {
      {"four tests, then a LEAF word", 4, leaf},
      {"five tests", 4, test},
      {"five tests, the fifth a RATIO with Y = 0", 4, ratio_reject},
      {"five tests, then a LEAF word", 5, leaf},
      {"six tests", 5, test},
  };

  uint64_t faults = 0;
  for (const Case& entry : cases) {
    const kp::ForestBank bank = chain(entry.tests, entry.last);
    tb.load_bank(tb.active ^ 1, bank);
    tb.swap();
    tb.idle(int(tree::kTriggerLag));
    tb.trigger(0, features);
    tb.finalize(0, 0xFF);
    tb.step();
    tb.close(0, false);
    tb.step();
    while (!tb.slots[0].done) tb.step();
    const kp::ForestResult expect = kp::forest_eval(bank, features);
    std::printf("tree_overrun: %s: class %d reason %d, model class %d fault %d\n", entry.name,
                tb.slots[0].cls, tb.slots[0].reason, expect.cls, expect.table_fault);
    faults += uint64_t(tree::tree_faults(bank, features));
    tb.release(0);
    tb.step();
  }
  tb.check_fault_counter();
  tb.bench.check(faults > 0, "no case counted a table fault");
  return tb.bench.finish();
}
