// Forest unit testbench: slot traffic, register port and checks against the forest model
#pragma once

#include <functional>

#include "Vdut.h"
#include "kp_tb.h"
#include "../../model/kp_forest.h"

#ifndef TB_ENABLE_FIT
#define TB_ENABLE_FIT 1
#endif

namespace tree {

constexpr int kSlots = 32;
constexpr int kChannels = kSlots / 2;
constexpr int kFeatures = 12;
// Features 8 to 11 are the fit's. Unless a test says otherwise they are 0
// and final from the trigger, as in a build without the fit.
constexpr uint16_t kFitFinal = 0xF00;
constexpr uint16_t kAllFinal = 0xFFF;
constexpr uint32_t kTreeBase = 0x10000;
constexpr uint32_t kCtrl = 0x12000;
constexpr uint32_t kStatus = 0x12004;
constexpr uint32_t kFaults = 0x12008;
constexpr uint32_t kSwap = 1;
constexpr uint32_t kValidate = 2;
constexpr uint32_t kClear = 3;
constexpr int kClassReject = 3;

// TREE_STATUS: bits 6 to 0 of the banks, then CLEARED of each bank and WALK
constexpr uint32_t kBankStatus = 0x7F;
constexpr uint32_t kStatusWalk = 1u << 9;
inline uint32_t status_cleared(int bank) { return 1u << (7 + bank); }
// The walk of a CLEAR that completes at edge w writes at edges w + 1 to w + 256
constexpr uint64_t kWalkWords = 256;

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

// Feature indices of a node word, 4 bits each: X is {[55], [61:59]} and Y
// is {[54], [58:56]}
inline uint64_t with_features(uint64_t word, int x, int y) {
  word &= ~(uint64_t{0x3F} << 56 | uint64_t{3} << 54);
  return word | uint64_t(x & 7) << 59 | uint64_t(y & 7) << 56 | uint64_t(x >> 3 & 1) << 55 |
         uint64_t(y >> 3 & 1) << 54;
}
inline int feature_x(uint64_t word) { return int(word >> 59 & 7) | int(word >> 55 & 1) << 3; }
inline int feature_y(uint64_t word) { return int(word >> 56 & 7) | int(word >> 54 & 1) << 3; }

// The model's result of a forest on twelve features. The reference
// traversal takes eight, so the features that the bank's reachable tests
// name, eight at most, are renumbered 0 to 7 for it and its needed masks
// are mapped back.
struct Expect {
  kp::ForestResult result{};
  uint16_t needed = 0;
  int faults = 0;
};

inline uint32_t reachable_nodes(const kp::ForestBank& bank, int tree) {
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

inline Expect evaluate(const kp::ForestBank& bank, const int32_t features[kFeatures]) {
  int slot_of[16];
  int feature_of[8] = {};
  int used = 0;
  for (auto& slot : slot_of) slot = -1;
  kp::ForestBank renamed = bank;
  auto rename = [&](int feature) {
    if (slot_of[feature] < 0) {
      if (used == 8) std::fprintf(stderr, "forest names more than eight features\n"), std::abort();
      feature_of[used] = feature;
      slot_of[feature] = used++;
    }
    return slot_of[feature];
  };
  for (int tree = 0; tree < bank.trees && tree < kp::kNumTrees; ++tree) {
    const uint32_t mask = reachable_nodes(bank, tree);
    for (int node = 0; node < kp::kTreeNodes; ++node) {
      if (!(mask >> node & 1)) continue;
      const uint64_t word = bank.node[tree][node];
      const unsigned type = unsigned(word >> 62);
      if (type != kp::kThreshold && type != kp::kRatio) continue;
      const int x = rename(feature_x(word));
      const int y = type == kp::kRatio ? rename(feature_y(word)) : 0;
      renamed.node[tree][node] = with_features(word, x, y);
    }
  }
  int32_t renamed_features[kFeatures] = {};
  for (int slot = 0; slot < used; ++slot) renamed_features[slot] = features[feature_of[slot]];

  Expect expect;
  expect.result = kp::forest_eval(renamed, renamed_features);
  for (int tree = 0; tree < kp::kNumTrees; ++tree)
    for (int slot = 0; slot < used; ++slot)
      if (uint32_t(expect.result.needed[tree]) >> slot & 1)
        expect.needed |= uint16_t(1u << feature_of[slot]);

  // Table faults are counted per tree, as the fault counter does
  for (int tree = 0; tree < renamed.trees && tree < kp::kNumTrees; ++tree) {
    kp::ForestBank single = renamed;
    single.trees = 1;
    for (int node = 0; node < kp::kTreeNodes; ++node)
      single.node[0][node] = renamed.node[tree][node];
    if (kp::forest_eval(single, renamed_features).table_fault) ++expect.faults;
  }
  return expect;
}

struct Slot {
  bool busy = false;
  bool closed = false;
  bool cancelled = false;
  bool done = false;
  bool table = false;
  int bank = 0;
  int32_t feat[kFeatures] = {};
  uint16_t final_mask = 0;
  uint64_t trigger_cycle = 0;
  uint64_t close_cycle = 0;
  uint64_t bound = 0;
  uint64_t done_cycle = 0;
  int cls = 0;
  int reason = 0;
  int faults = 0;
  Expect expect{};
};

struct Access {
  uint32_t rdata = 0;
  bool error = false;
  int waits = 0;
  // The edge that completed it
  uint64_t edge = 0;
};

inline int tree_faults(const kp::ForestBank& bank, const int32_t features[kFeatures]) {
  return evaluate(bank, features).faults;
}

// Stand-ins for the channels' fit weight memories on the host port. A write
// or walk write is taken in its first cycle. A read waits read_delay[c]
// cycles for its ready, and the port must hold it meanwhile. Every write
// that lands is logged with its edge.
class FitChannels {
 public:
  static constexpr int kWords = 512;

  struct Write {
    uint64_t edge;
    uint32_t valid;
    bool clear;
    int bank;
    unsigned addr;
    uint32_t data;
  };

  explicit FitChannels(kp::Bench<Vdut>& bench) : bench_(bench) {
    for (auto& channel : memory)
      for (auto& bank : channel)
        for (auto& word : bank) word = uint32_t(bench_.random());
  }

  // Before an edge: ready and read data for the request on the port
  void drive(Vdut* dut) {
    if (!dut->rst_n) reading_ = false;
    const uint32_t valid = dut->fit_host_valid;
    const bool write = dut->fit_host_write;
    const bool clear = dut->fit_host_clear;
    const int bank = dut->fit_host_bank;
    const unsigned addr = dut->fit_host_addr & (kWords - 1);
    uint32_t ready = uint32_t(bench_.random()) & ~valid & 0xFFFF;
    kp::Bits rdata = bench_.random_bits(32 * kChannels);
    taking_ = false;

    if (valid != 0 && (write || clear)) {
      bench_.check(!(write && clear), "fit host port writes and walks at once");
      bench_.check(!clear || valid == 0xFFFF, "walk write to channels %04x only", valid);
      bench_.check(!reading_, "fit host write while a read waits");
      ready |= valid;
      taking_ = true;
      pending_ = Write{bench_.cycle() + 1, valid, clear, bank, clear ? addr & 0xFF : addr,
                       uint32_t(dut->fit_host_wdata)};
    } else if (valid != 0) {
      const int channel = __builtin_ctz(valid);
      bench_.check((valid & (valid - 1)) == 0, "fit host read of channels %04x", valid);
      if (reading_) {
        bench_.check(channel == read_channel_ && bank == read_bank_ && addr == read_addr_,
                     "fit host read changed while it waits");
        ++read_age_;
      } else {
        reading_ = true;
        read_channel_ = channel;
        read_bank_ = bank;
        read_addr_ = addr;
        read_age_ = 0;
        ++reads;
      }
      if (read_age_ >= read_delay[channel]) {
        ready |= valid;
        rdata[size_t(channel)] = memory[channel][bank][addr];
        reading_ = false;
      }
    } else {
      bench_.check(!reading_, "fit host read dropped before its ready");
      reading_ = false;
    }
    dut->fit_host_ready = uint16_t(ready);
    kp::put(dut->fit_host_rdata, rdata);
  }

  // After the edge: what the channels took
  void land() {
    if (!taking_) return;
    const Write& write = pending_;
    for (int channel = 0; channel < kChannels; ++channel) {
      if (!(write.valid >> channel & 1)) continue;
      if (write.clear) {
        memory[channel][write.bank][write.addr] = 0;
        memory[channel][write.bank][write.addr | 256] = 0;
      } else {
        memory[channel][write.bank][write.addr] = write.data;
      }
    }
    log.push_back(write);
  }

  // Reset abandons a read; the memories keep their contents
  void reset() { reading_ = false; }

  uint32_t memory[kChannels][2][kWords];
  int read_delay[kChannels] = {};
  uint64_t reads = 0;
  std::vector<Write> log;

 private:
  kp::Bench<Vdut>& bench_;
  bool taking_ = false;
  Write pending_{};
  bool reading_ = false;
  int read_channel_ = 0;
  int read_bank_ = 0;
  unsigned read_addr_ = 0;
  int read_age_ = 0;
};

class TreeBench {
 public:
  TreeBench(int argc, char** argv, const char* name, uint64_t max_cycles)
      : bench(argc, argv, name, max_cycles), dut(bench.dut.get()), fit(bench) {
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
    fit.reset();
    walking = false;
    cleared[0] = cleared[1] = false;
    swap_hold_end = 0;
    faults_min = faults_max = 0;
  }

  // Slot stimulus for the next edge; final_now are the bits set with the trigger
  void trigger(int slot, const int32_t features[kFeatures], uint16_t final_now = kFitFinal) {
    next_trigger |= 1u << slot;
    for (int i = 0; i < kFeatures; ++i) pending_feat[slot][i] = features[i];
    next_final[slot] |= final_now;
  }
  void finalize(int slot, uint16_t mask) { next_final[slot] |= mask; }
  void close(int slot, bool cancel) {
    next_close |= 1u << slot;
    if (cancel) next_cancel |= 1u << slot;
  }
  void release(int slot) { next_release |= 1u << slot; }

  bool held(int bank) const {
    if (bank != active && bench.cycle() < swap_hold_end) return true;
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
        slot.expect = evaluate(image[trigger_bank], slot.feat);
        slot.faults = slot.expect.faults;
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
        bench.check(slots[s].final_mask == kAllFinal, "slot %d closed before its features are final",
                    s);
      }
    }

    // Inputs. Features that are not final carry noise.
    dut->slot_trigger = in_reset ? 0 : next_trigger;
    dut->slot_close = in_reset ? 0 : next_close;
    dut->slot_cancel = in_reset ? 0 : next_cancel;
    dut->slot_release = in_reset ? 0 : next_release;
    kp::Bits final_bits(kp::words_for(kSlots * kFeatures), 0);
    for (int s = 0; s < kSlots; ++s)
      for (int i = 0; i < kFeatures; ++i)
        if (slots[s].final_mask >> i & 1)
          final_bits[size_t((s * kFeatures + i) / 32)] |= 1u << ((s * kFeatures + i) % 32);
    kp::put(dut->slot_final, final_bits);
    for (int s = 0; s < kSlots; ++s)
      for (int i = 0; i < kFeatures; ++i)
        dut->slot_feat[s * kFeatures + i] =
            (slots[s].final_mask >> i & 1) ? uint32_t(slots[s].feat[i]) : uint32_t(bench.random());

    const uint32_t released = in_reset ? 0 : next_release;
    const uint32_t cancelled = in_reset ? 0 : next_cancel;
    next_trigger = next_close = next_cancel = next_release = 0;
    for (auto& mask : next_final) mask = 0;

    bench.settle();
    fit.drive(dut);
    bench.tick();
    fit.land();
    if (dut->rst_n == 0) return;

    // Bit k of the history is the bank that was active before edge now - k
    for (uint64_t k = 0; k < kTriggerLag; ++k) {
      const int expected = bench.cycle() >= k ? active_before[(bench.cycle() - k) % kHistory] : 0;
      bench.check(int(dut->bank_history >> k & 1) == expected, "bank_history bit %d is %d", int(k),
                  int(dut->bank_history >> k & 1));
    }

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
        result.edge = bench.cycle();
        if (TB_ENABLE_FIT && write && address == kCtrl && (data & 3) == kClear && !result.error) {
          settle_walk(result.edge);
          walking = true;
          walk_bank = int(data >> 4 & 1);
          walk_edge = result.edge;
        }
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

  // A walk that has ended by the given edge sets its bank's CLEARED bit
  void settle_walk(uint64_t edge) {
    if (walking && edge > walk_edge + kWalkWords) {
      cleared[walk_bank] = true;
      walking = false;
    }
  }

  // CLEARED and WALK of a TREE_STATUS read completing at its edge
  uint32_t walk_status(uint64_t edge) {
    settle_walk(edge);
    uint32_t bits = walking && edge > walk_edge ? kStatusWalk : 0;
    for (int bank = 0; bank < 2; ++bank)
      if (cleared[bank]) bits |= status_cleared(bank);
    return bits;
  }

  // Checks the fit bits of a TREE_STATUS read and returns the bank bits
  uint32_t bank_status(const Access& result) {
    const uint32_t expected = walk_status(result.edge);
    bench.check((result.rdata & ~kBankStatus) == expected,
                "TREE_STATUS %03x at edge %" PRIu64 ", fit bits expected %03x", result.rdata,
                result.edge, expected);
    return result.rdata & kBankStatus;
  }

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
    return reachable_nodes(bank, tree);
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
      swap_hold_end = bench.cycle() + kSwapHold;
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
  FitChannels fit;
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

  // The last CLEAR walk and the banks cleared since reset
  bool walking = false;
  int walk_bank = 0;
  uint64_t walk_edge = 0;
  bool cleared[2] = {false, false};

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
    uint16_t needed = 0;
    if (slot.table) {
      const kp::ForestResult& result = slot.expect.result;
      expect_class = result.cls;
      expect_reason = (result.forest_reject ? 1 : 0) | (result.table_fault ? 2 : 0);
      needed = slot.expect.needed;
    }
    bench.check(slot.cls == expect_class && slot.reason == expect_reason,
                "slot %d class %d reason %d, model class %d reason %d (sum %d)", s, slot.cls,
                slot.reason, expect_class, expect_reason, slot.expect.result.score_sum);
    bench.check((needed & ~slot.final_mask) == 0,
                "slot %d done before its features 0x%03x were final (0x%03x)", s, needed,
                slot.final_mask);
  }

  static constexpr uint64_t kHistory = 64;
  int active_before[kHistory] = {};
  uint64_t swap_hold_end = 0;
  uint32_t next_trigger = 0;
  uint32_t next_close = 0;
  uint32_t next_cancel = 0;
  uint32_t next_release = 0;
  uint16_t next_final[kSlots] = {};
  int32_t pending_feat[kSlots][kFeatures] = {};
};

}  // namespace tree
