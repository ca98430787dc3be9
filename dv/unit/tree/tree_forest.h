// Random forests and slot traffic for the forest unit tests
#pragma once

#include "tree_bench.h"

namespace tree {

class ForestMaker {
 public:
  explicit ForestMaker(kp::Bench<Vdut>& bench) : bench_(bench) {}

  int32_t value() {
    switch (bench_.below(10)) {
      case 0: return -int32_t(bench_.below(1000));
      case 1: return 0;
      case 2: return bench_.chance(50) ? INT32_MAX : INT32_MIN;
      case 3: return int32_t(bench_.random());
      default: return int32_t(bench_.below(1 << 20)) + 1;
    }
  }

  uint16_t scale() {
    switch (bench_.below(6)) {
      case 0: return 0;
      case 1: return 0xFFFF;
      default: return uint16_t(bench_.random());
    }
  }

  uint16_t leaf() {
    if (bench_.chance(1)) return kp::child_reject();
    return kp::child_leaf(int(bench_.below(256)) - 128);
  }

  // Mostly positive features, so that a RATIO node rarely ends in a reject leaf
  void features(int32_t out[kFeatures]) {
    for (int i = 0; i < kFeatures; ++i)
      out[i] = bench_.chance(4) ? -int32_t(bench_.below(2)) : value() & INT32_MAX;
  }

  // Eight complete trees of five tests, 31 words each
  kp::ForestBank full_forest() {
    kp::ForestBank bank = forest(false);
    bank.trees = kp::kNumTrees;
    for (int tree = 0; tree < bank.trees; ++tree) {
      int next = 0;
      build(bank.node[tree], next, kp::kMaxTests, true);
    }
    return bank;
  }

  kp::ForestBank forest(bool allow_overrun) {
    choose_features();
    kp::ForestBank bank{};
    bank.trees = 1 + int(bench_.below(kp::kNumTrees));
    const int span = 40 * bank.trees;
    bank.neutron_thr = int16_t(int(bench_.below(2 * span + 1)) - span);
    bank.gamma_thr = int16_t(bank.neutron_thr - int(bench_.below(80)));
    const int overrun_tree = allow_overrun && bench_.chance(25) ? int(bench_.below(uint64_t(bank.trees))) : -1;
    for (int tree = 0; tree < bank.trees; ++tree) {
      int next = 0;
      if (tree == overrun_tree) {
        overrun(bank.node[tree]);
      } else if (bench_.chance(5)) {
        bank.node[tree][0] = kp::node_leaf(leaf());
      } else {
        build(bank.node[tree], next, 1 + int(bench_.below(kp::kMaxTests)), false);
      }
    }
    return bank;
  }

 private:
  // Each forest tests eight of the twelve features, which the model's
  // renumbering needs
  void choose_features() {
    int all[kFeatures];
    for (int i = 0; i < kFeatures; ++i) all[i] = i;
    for (int i = 0; i < 8; ++i) {
      const int pick = i + int(bench_.below(uint64_t(kFeatures - i)));
      std::swap(all[i], all[pick]);
      chosen_[i] = all[i];
    }
  }
  int feature() { return chosen_[bench_.below(8)]; }

  // Preorder indices, so every child is above its parent
  int build(uint64_t* nodes, int& next, int depth, bool full) {
    const int index = next++;
    uint16_t children[2];
    for (auto& child : children) {
      if (depth > 1 && next < kp::kTreeNodes && (full || bench_.chance(70)))
        child = kp::child_node(build(nodes, next, depth - 1, full));
      else
        child = leaf();
    }
    const int x = feature();
    if (bench_.chance(50))
      nodes[index] = with_features(kp::node_threshold(0, value(), children[0], children[1]), x,
                                   int(bench_.below(16)));
    else
      nodes[index] = with_features(
          kp::node_ratio(0, 0, scale(), scale(), children[0], children[1]), x, feature());
    return index;
  }

  // Six tests on the always-true path
  void overrun(uint64_t* nodes) {
    for (int node = 0; node < kp::kMaxTests + 1; ++node) {
      const uint16_t next = node < kp::kMaxTests ? kp::child_node(node + 1) : leaf();
      nodes[node] = with_features(kp::node_threshold(0, INT32_MIN, next, leaf()), feature(), 0);
    }
  }

  kp::Bench<Vdut>& bench_;
  int chosen_[8] = {0, 1, 2, 3, 4, 5, 6, 7};
};

// Events on random slots: features final at random times, close with the last
// of them, optional cancel at close, release some cycles after done
class Traffic {
 public:
  Traffic(TreeBench& tb, ForestMaker& maker) : tb_(tb), maker_(maker) {}

  void operator()() {
    kp::Bench<Vdut>& bench = tb_.bench;
    const uint64_t now = bench.cycle();
    uint32_t closing = 0;
    // With a period, one trigger on average every period cycles on a free slot
    int chosen = -1;
    if (period != 0 && bench.below(period) == 0) {
      int free[kSlots];
      int count = 0;
      for (int s = 0; s < kSlots; ++s)
        if (!tb_.slots[s].busy && !(plans_[s].started && !plans_[s].released)) free[count++] = s;
      if (count > 0) chosen = free[bench.below(uint64_t(count))];
    }
    for (int s = 0; s < kSlots; ++s) {
      Slot& slot = tb_.slots[s];
      Plan& plan = plans_[s];
      if (!slot.busy) {
        if (plan.started && !plan.released) continue;
        const bool start = period == 0 ? bench.chance(rate) : s == chosen;
        if (triggers_left > 0 && start) {
          int32_t features[kFeatures];
          maker_.features(features);
          tb_.trigger(s, features, 0);
          const uint64_t length = min_length + bench.below(max_length - min_length + 1);
          for (auto& at : plan.final_at) at = now + 1 + bench.below(length + 1);
          plan.close_at = now + 1 + length;
          for (auto at : plan.final_at) plan.close_at = std::max(plan.close_at, at);
          plan.cancel = bench.chance(cancel_percent);
          plan.started = true;
          plan.released = false;
          plan.release_at = 0;
          --triggers_left;
        }
        continue;
      }
      plan.released = false;
      if (!slot.closed) {
        uint16_t mask = 0;
        for (int i = 0; i < kFeatures; ++i)
          if (plan.final_at[i] <= now) mask |= uint16_t(1u << i);
        // Two slots of one channel never close together
        const bool sibling = closing >> (s ^ 1) & 1;
        if (now >= plan.close_at && !sibling) {
          tb_.finalize(s, kAllFinal);
          tb_.close(s, plan.cancel);
          closing |= 1u << s;
        } else {
          tb_.finalize(s, mask);
        }
        continue;
      }
      if (slot.done && plan.release_at == 0) plan.release_at = now + 1 + bench.below(20);
      if (plan.release_at != 0 && now >= plan.release_at) {
        tb_.release(s);
        plan.released = true;
        plan.started = false;
        plan.release_at = 0;
        ++events;
      }
    }
  }

  int triggers_left = 0;
  unsigned rate = 5;
  uint64_t period = 0;
  uint64_t min_length = 0;
  uint64_t max_length = 60;
  unsigned cancel_percent = 10;
  uint64_t events = 0;

 private:
  struct Plan {
    bool started = false;
    bool released = true;
    bool cancel = false;
    uint64_t final_at[kFeatures] = {};
    uint64_t close_at = 0;
    uint64_t release_at = 0;
  };

  TreeBench& tb_;
  ForestMaker& maker_;
  Plan plans_[kSlots];
};

}  // namespace tree
