// Forest unit testbench: slot traffic, register port and checks against the forest model
#pragma once

#include <functional>

#include "Vdut.h"
#include "kp_tb.h"
#include "../../model/kp_forest.h"

namespace tree {

constexpr int kSlots = 32;
constexpr int kFeatures = 8;
constexpr uint32_t kTreeBase = 0x10000;
constexpr uint32_t kCtrl = 0x12000;
constexpr uint32_t kStatus = 0x12004;
constexpr uint32_t kFaults = 0x12008;
constexpr uint32_t kSwap = 1;
constexpr uint32_t kValidate = 2;
constexpr uint32_t kClear = 3;
constexpr int kClassReject = 3;

// Edges from a trigger's own edge to its slot_trigger pulse, and the cycles
// the old bank stays held after a swap
constexpr uint64_t kTriggerLag = 10;
constexpr uint64_t kSwapHold = 32;

// Bound from close to done with at most 16 slots waiting: 180 cycles for 16
// closes of a k = 5 forest, plus 25 for contexts of open events that still
// hold the five barrel positions at close
constexpr uint64_t kCloseBound = 205;
constexpr int kBoundSlots = 16;
// With all 32 slots closed and waiting the second half runs after the first
constexpr uint64_t kOverloadBound = 2 * kCloseBound;

inline uint32_t node_address(int bank, int tree, int node, bool high) {
  return kTreeBase + 0x1000u * bank + 0x100u * tree + 8u * node + (high ? 4u : 0u);
}
inline uint32_t trees_address(int bank) { return 0x12010u + 0x10u * bank; }
inline uint32_t neutron_address(int bank) { return 0x12014u + 0x10u * bank; }
inline uint32_t gamma_address(int bank) { return 0x12018u + 0x10u * bank; }
inline uint32_t command(uint32_t op, int bank) { return op | uint32_t(bank) << 4; }

struct Slot {
  bool busy = false;
  bool closed = false;
  bool cancelled = false;
  bool done = false;
  bool table = false;
  int bank = 0;
  int32_t feat[kFeatures] = {};
  uint8_t final_mask = 0;
  uint64_t trigger_cycle = 0;
  uint64_t close_cycle = 0;
  uint64_t bound = 0;
  uint64_t done_cycle = 0;
  int cls = 0;
  int reason = 0;
  int faults = 0;
  kp::ForestResult expect{};
};

struct Access {
  uint32_t rdata = 0;
  bool error = false;
  int waits = 0;
};

// Table faults of a forest counted per tree, as the fault counter does
inline int tree_faults(const kp::ForestBank& bank, const int32_t features[kFeatures]) {
  int faults = 0;
  for (int tree = 0; tree < bank.trees; ++tree) {
    kp::ForestBank single = bank;
    single.trees = 1;
    for (int node = 0; node < kp::kTreeNodes; ++node) single.node[0][node] = bank.node[tree][node];
    if (kp::forest_eval(single, features).table_fault) ++faults;
  }
  return faults;
}

class TreeBench {
 public:
  TreeBench(int argc, char** argv, const char* name, uint64_t max_cycles)
      : bench(argc, argv, name, max_cycles), dut(bench.dut.get()) {
    for (auto& bank : image) bank = kp::ForestBank{};
    reset(4);
  }

  // Reset of the unit alone; memory contents survive, bank state does not
  void reset(int cycles) {
    dut->rst_n = 0;
    dut->s_reg_valid = 0;
    dut->s_reg_write = 0;
    dut->s_reg_addr = 0;
    dut->s_reg_wdata = 0;
    for (int i = 0; i < cycles; ++i) step();
    dut->rst_n = 1;
    for (auto& slot : slots) slot = Slot{};
    active = 0;
    valid[0] = valid[1] = false;
    for (auto& bank : active_before) bank = 0;
    last_swap = 0;
    faults_min = faults_max = 0;
  }

  // Slot stimulus for the next edge
  void trigger(int slot, const int32_t features[kFeatures]) {
    next_trigger |= 1u << slot;
    for (int i = 0; i < kFeatures; ++i) pending_feat[slot][i] = features[i];
  }
  void finalize(int slot, uint8_t mask) { next_final[slot] |= mask; }
  void close(int slot, bool cancel) {
    next_close |= 1u << slot;
    if (cancel) next_cancel |= 1u << slot;
  }
  void release(int slot) { next_release |= 1u << slot; }

  bool held(int bank) const {
    if (bank != active && bench.cycle() < last_swap + kSwapHold) return true;
    for (const auto& slot : slots)
      if (slot.busy && slot.bank == bank) return true;
    return false;
  }

  // One edge with the staged slot events, then the output checks
  void step() {
    if (traffic) traffic();
    const bool in_reset = dut->rst_n == 0;

    // Triggers latch the bank that was active before their own edge
    const uint64_t edge = bench.cycle() + 1;
    active_before[edge % kHistory] = active;
    const int trigger_bank = edge > kTriggerLag ? active_before[(edge - kTriggerLag) % kHistory] : 0;
    for (int s = 0; s < kSlots; ++s) {
      if (!(next_trigger >> s & 1) || in_reset) continue;
      Slot& slot = slots[s];
      bench.check(!slot.busy, "slot %d triggered while busy", s);
      slot = Slot{};
      slot.busy = true;
      slot.bank = trigger_bank;
      slot.table = valid[trigger_bank];
      slot.trigger_cycle = bench.cycle() + 1;
      for (int i = 0; i < kFeatures; ++i) slot.feat[i] = pending_feat[s][i];
      if (slot.table) {
        slot.expect = kp::forest_eval(image[trigger_bank], slot.feat);
        slot.faults = tree_faults(image[trigger_bank], slot.feat);
      }
    }
    int waiting = 0;
    for (const auto& slot : slots) waiting += slot.busy && slot.closed && !slot.done;
    for (int s = 0; s < kSlots; ++s) waiting += !in_reset && slots[s].busy && (next_close >> s & 1);
    for (int s = 0; s < kSlots; ++s) {
      if (in_reset || !slots[s].busy) continue;
      slots[s].final_mask |= next_final[s];
      if (next_close >> s & 1) {
        slots[s].closed = true;
        slots[s].close_cycle = bench.cycle();
        slots[s].cancelled = next_cancel >> s & 1;
        slots[s].bound = waiting <= kBoundSlots ? kCloseBound : kOverloadBound;
        bench.check(slots[s].final_mask == 0xFF, "slot %d closed before its features are final", s);
      }
    }

    // Inputs. Features that are not final carry noise.
    dut->slot_trigger = in_reset ? 0 : next_trigger;
    dut->slot_close = in_reset ? 0 : next_close;
    dut->slot_cancel = in_reset ? 0 : next_cancel;
    dut->slot_release = in_reset ? 0 : next_release;
    for (int w = 0; w < 8; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 4; ++b) word |= uint32_t(slots[w * 4 + b].final_mask) << (8 * b);
      dut->slot_final[w] = word;
    }
    for (int s = 0; s < kSlots; ++s)
      for (int i = 0; i < kFeatures; ++i)
        dut->slot_feat[s * kFeatures + i] =
            (slots[s].final_mask >> i & 1) ? uint32_t(slots[s].feat[i]) : uint32_t(bench.random());

    const uint32_t released = in_reset ? 0 : next_release;
    const uint32_t cancelled = in_reset ? 0 : next_cancel;
    next_trigger = next_close = next_cancel = next_release = 0;
    for (auto& mask : next_final) mask = 0;

    bench.tick();
    if (dut->rst_n == 0) return;

    if (dut->table_fault) ++fault_pulses;
    for (int s = 0; s < kSlots; ++s) {
      Slot& slot = slots[s];
      if (released >> s & 1) {
        bench.check(slot.busy && slot.done, "slot %d released before done", s);
        slot.busy = false;
        continue;
      }
      check_slot(s, cancelled >> s & 1);
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // Register access, held until ready. The hooks run before the first edge of
  // the access and before the completing edge.
  Access access(bool write, uint32_t address, uint32_t data,
                const std::function<void()>& at_completion = nullptr,
                const std::function<void()>& at_start = nullptr) {
    Access result;
    if (at_start) at_start();
    dut->s_reg_valid = 1;
    dut->s_reg_write = write;
    dut->s_reg_addr = address;
    dut->s_reg_wdata = data;
    while (true) {
      bench.settle();
      if (dut->s_reg_ready) {
        result.rdata = dut->s_reg_rdata;
        result.error = dut->s_reg_error;
        if (at_completion) at_completion();
        step();
        break;
      }
      step();
      ++result.waits;
      if (result.waits > 1000) bench.fatal("register access to 0x%05x never completes", address);
    }
    dut->s_reg_valid = 0;
    return result;
  }
  Access write(uint32_t address, uint32_t data, const std::function<void()>& hook = nullptr) {
    return access(true, address, data, hook);
  }
  Access read(uint32_t address) { return access(false, address, 0); }

  void expect_write(uint32_t address, uint32_t data, bool error, const char* what) {
    const Access result = write(address, data);
    bench.check(result.error == error, "%s: PSLVERR %d, expected %d", what, result.error, error);
  }
  uint32_t expect_read(uint32_t address, bool error, const char* what) {
    const Access result = read(address);
    bench.check(result.error == error, "%s: PSLVERR %d, expected %d", what, result.error, error);
    return result.rdata;
  }

  // Node write, low then high word; returns the outcome of the high word
  bool write_node(int bank, int tree, int node, uint64_t word) {
    const Access low = write(node_address(bank, tree, node, false), uint32_t(word));
    const Access high = write(node_address(bank, tree, node, true), uint32_t(word >> 32));
    return low.error || high.error;
  }

  // Nodes reachable from the root of one tree
  static uint32_t reachable(const kp::ForestBank& bank, int tree) {
    uint32_t mask = 1;
    for (int node = 0; node < kp::kTreeNodes; ++node) {
      if (!(mask >> node & 1)) continue;
      const uint64_t word = bank.node[tree][node];
      for (int lsb : {42, 32}) {
        const unsigned child = unsigned(word >> lsb) & 0x3FF;
        if ((child >> 8) == kp::kChildNode) mask |= 1u << (child & 0x1F);
      }
    }
    return mask;
  }

  // Loads, validates and records a whole bank; the bank must be free
  void load_bank(int bank, const kp::ForestBank& forest) {
    while (held(bank)) step();
    bool error = false;
    error |= write(kCtrl, command(kClear, bank)).error;
    error |= write(trees_address(bank), uint32_t(forest.trees)).error;
    error |= write(neutron_address(bank), uint16_t(forest.neutron_thr)).error;
    error |= write(gamma_address(bank), uint16_t(forest.gamma_thr)).error;
    for (int tree = 0; tree < forest.trees; ++tree) {
      const uint32_t mask = reachable(forest, tree);
      for (int node = 0; node < kp::kTreeNodes; ++node)
        if (mask >> node & 1) error |= write_node(bank, tree, node, forest.node[tree][node]);
    }
    error |= write(kCtrl, command(kValidate, bank)).error;
    bench.check(!error, "loading bank %d was refused", bank);
    image[bank] = forest;
    valid[bank] = !error;
  }

  // Swap, optionally with triggers staged for the completing edge
  bool swap(const std::function<void()>& at_completion = nullptr) {
    const bool expect_error = !valid[active ^ 1];
    const Access result = write(kCtrl, command(kSwap, 0), at_completion);
    bench.check(result.error == expect_error, "SWAP: PSLVERR %d, expected %d", result.error,
                expect_error);
    if (!result.error) {
      active ^= 1;
      last_swap = bench.cycle();
    }
    return !result.error;
  }

  // Waits for every busy slot to be done and released by the traffic
  void drain(uint64_t limit) {
    const uint64_t end = bench.cycle() + limit;
    while (bench.cycle() < end) {
      bool any = false;
      for (const auto& slot : slots) any |= slot.busy;
      if (!any) return;
      step();
    }
    bench.check(false, "slots still busy after %" PRIu64 " cycles", limit);
  }

  void check_fault_counter() {
    const uint32_t counted = read(kFaults).rdata;
    bench.check(counted >= faults_min && counted <= faults_max,
                "TREE_FAULTS %u, expected %" PRIu64 " to %" PRIu64, counted, faults_min,
                faults_max);
  }

  int done_class(int slot) const { return int(dut->tree_class >> (2 * slot)) & 3; }
  int done_reason(int slot) const { return int(dut->tree_reason >> (2 * slot)) & 3; }

  kp::Bench<Vdut> bench;
  Vdut* dut;
  Slot slots[kSlots];
  kp::ForestBank image[2];
  int active = 0;
  bool valid[2] = {false, false};
  uint64_t faults_min = 0;
  uint64_t faults_max = 0;
  uint64_t fault_pulses = 0;
  uint64_t class_count[4] = {};
  uint64_t latency_max = 0;
  uint64_t latency_sum = 0;
  uint64_t latency_count = 0;
  std::function<void()> traffic;

 private:
  void check_slot(int s, bool cancelled_now) {
    Slot& slot = slots[s];
    const bool done = dut->tree_done >> s & 1;
    if (!slot.busy) {
      bench.check(!done, "slot %d done while free", s);
      return;
    }
    bench.check((dut->tree_bank >> s & 1) == uint32_t(slot.bank), "slot %d bank %d, expected %d", s,
                int(dut->tree_bank >> s & 1), slot.bank);

    if (slot.done) {
      bench.check(done, "slot %d done dropped before release", s);
      bench.check(done_class(s) == slot.cls && done_reason(s) == slot.reason,
                  "slot %d class or reason changed while done", s);
      return;
    }
    if (!done) {
      if (cancelled_now)
        bench.check(false, "slot %d not done in the cycle after its cancel", s);
      if (slot.closed && bench.cycle() - slot.close_cycle > slot.bound)
        bench.check(false, "slot %d not done %" PRIu64 " cycles after close", s, slot.bound);
      return;
    }

    // Done rises
    slot.done = true;
    slot.done_cycle = bench.cycle();
    slot.cls = done_class(s);
    slot.reason = done_reason(s);
    if (slot.cancelled) {
      bench.check(slot.reason == 0, "cancelled slot %d has reasons %d", s, slot.reason);
      faults_max += uint64_t(slot.faults);
      return;
    }
    faults_min += uint64_t(slot.faults);
    faults_max += uint64_t(slot.faults);
    ++class_count[slot.cls];
    if (slot.closed) {
      const uint64_t latency = slot.done_cycle - slot.close_cycle;
      latency_max = std::max(latency_max, latency);
      latency_sum += latency;
      ++latency_count;
    }
    int expect_class = kClassReject;
    int expect_reason = 3;
    uint8_t needed = 0;
    if (slot.table) {
      expect_class = slot.expect.cls;
      expect_reason = (slot.expect.forest_reject ? 1 : 0) | (slot.expect.table_fault ? 2 : 0);
      for (int tree = 0; tree < kp::kNumTrees; ++tree) needed |= slot.expect.needed[tree];
    }
    bench.check(slot.cls == expect_class && slot.reason == expect_reason,
                "slot %d class %d reason %d, model class %d reason %d (sum %d)", s, slot.cls,
                slot.reason, expect_class, expect_reason, slot.expect.score_sum);
    bench.check((needed & ~slot.final_mask) == 0,
                "slot %d done before its features 0x%02x were final (0x%02x)", s, needed,
                slot.final_mask);
  }

  static constexpr uint64_t kHistory = 64;
  int active_before[kHistory] = {};
  uint64_t last_swap = 0;
  uint32_t next_trigger = 0;
  uint32_t next_close = 0;
  uint32_t next_cancel = 0;
  uint32_t next_release = 0;
  uint8_t next_final[kSlots] = {};
  int32_t pending_feat[kSlots][kFeatures] = {};
};

}  // namespace tree
