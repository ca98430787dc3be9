// Random forests under random slot traffic, with bank swaps, cancels and node read-back
#include "tree_forest.h"

int main(int argc, char** argv) {
  tree::TreeBench tb(argc, argv, "tree_random", 3000000);
  tree::ForestMaker maker(tb.bench);
  tree::Traffic traffic(tb, maker);
  tb.traffic = [&traffic]() { traffic(); };

  tb.load_bank(1, maker.forest(true));
  tb.swap();

  const int rounds = 24;
  for (int round = 0; round < rounds; ++round) {
    traffic.triggers_left = 40 + int(tb.bench.below(40));
    traffic.rate = 1 + unsigned(tb.bench.below(12));
    traffic.max_length = tb.bench.below(4) == 0 ? 4 : 80;
    traffic.cancel_percent = unsigned(tb.bench.below(20));

    // Reload the other bank once the slots that hold it are gone
    const int other = tb.active ^ 1;
    while (tb.held(other)) tb.step();
    tb.load_bank(other, maker.forest(true));

    // Read back some nodes while the evaluators run the active bank
    for (int i = 0; i < 6; ++i) {
      const int tree = int(tb.bench.below(uint64_t(tb.image[other].trees)));
      const int node = int(tb.bench.below(kp::kTreeNodes));
      if (!(tree::TreeBench::reachable(tb.image[other], tree) >> node & 1)) continue;
      if (tb.held(other)) break;
      const uint64_t word = tb.image[other].node[tree][node];
      const uint32_t low = tb.expect_read(tree::node_address(other, tree, node, false), false,
                                          "node read, low word");
      const uint32_t high = tb.expect_read(tree::node_address(other, tree, node, true), false,
                                           "node read, high word");
      tb.bench.check(low == uint32_t(word) && high == uint32_t(word >> 32),
                     "bank %d tree %d node %d reads %08x%08x, written %016" PRIx64, other, tree,
                     node, high, low, word);
    }

    // Swap, half the time with triggers on free slots at the completing edge
    if (tb.bench.chance(50)) {
      tb.swap([&tb]() {
        int32_t features[tree::kFeatures];
        for (int s = 0; s < tree::kSlots; ++s)
          if (!tb.slots[s].busy && tb.bench.chance(30)) {
            for (auto& value : features) value = int32_t(tb.bench.below(1000));
            tb.trigger(s, features);
            tb.finalize(s, 0xFF);
          }
      });
    } else {
      tb.swap();
    }

    while (traffic.triggers_left > 0) tb.step();
  }

  // Slots triggered in the swap hook close at once under the traffic
  tb.drain(5000);
  tb.check_fault_counter();
  tb.bench.check(tb.fault_pulses <= tb.faults_max && (tb.faults_min == 0 || tb.fault_pulses > 0),
                 "%" PRIu64 " table fault pulses for %" PRIu64 " to %" PRIu64 " faults",
                 tb.fault_pulses, tb.faults_min, tb.faults_max);
  std::printf("tree_random: %" PRIu64 " events, %" PRIu64 " table faults, %" PRIu64 " fault pulses\n",
              traffic.events, tb.faults_max, tb.fault_pulses);
  std::printf("tree_random: classes gamma %" PRIu64 ", neutron %" PRIu64 ", ambiguous %" PRIu64
              ", reject %" PRIu64 "\n", tb.class_count[0], tb.class_count[1], tb.class_count[2],
              tb.class_count[3]);
  for (int cls = 0; cls < 4; ++cls)
    tb.bench.check(tb.class_count[cls] > 10, "class %d seen only %" PRIu64 " times", cls,
                   tb.class_count[cls]);
  tb.bench.check(traffic.events > 500, "only %" PRIu64 " events", traffic.events);
  return tb.bench.finish();
}
