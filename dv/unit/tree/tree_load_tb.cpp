// Table load rules, bank commands, bank use at triggers, node reads and reset
#include "tree_bench.h"

namespace {

using tree::TreeBench;

constexpr uint32_t kStatusActive = 1u << 0;

uint32_t status_valid(int bank) { return 1u << (1 + bank); }
uint32_t status_held(int bank) { return 1u << (3 + bank); }
uint32_t status_failed(int bank) { return 1u << (5 + bank); }

uint64_t word_with(uint64_t word, int lsb, int width, uint64_t value) {
  const uint64_t mask = ((uint64_t{1} << width) - 1) << lsb;
  return (word & ~mask) | (value << lsb & mask);
}

// A small valid forest on one bank: tree 0 tests feature 0 and leads to a leaf word
kp::ForestBank small_forest() {
  kp::ForestBank bank{};
  bank.trees = 1;
  bank.neutron_thr = 1;
  bank.gamma_thr = -1;
  bank.node[0][0] = kp::node_threshold(0, 10, kp::child_node(3), kp::child_leaf(-5));
  bank.node[0][3] = kp::node_leaf(kp::child_leaf(5));
  return bank;
}

class LoadTest {
 public:
  explicit LoadTest(TreeBench& tb) : tb_(tb) {}

  uint32_t status() {
    const tree::Access result = tb_.read(tree::kStatus);
    tb_.bench.check(!result.error, "TREE_STATUS: PSLVERR");
    return tb_.bank_status(result);
  }

  uint64_t read_node(int bank, int tree, int node, bool error) {
    const uint32_t low = tb_.expect_read(tree::node_address(bank, tree, node, false), error,
                                         "node read, low word");
    const uint32_t high = tb_.expect_read(tree::node_address(bank, tree, node, true), error,
                                          "node read, high word");
    return uint64_t(high) << 32 | low;
  }

  // A refused write to a free bank: PSLVERR, the failed flag, and nothing else changes
  void refused_on_free_bank(const char* what, const std::function<bool()>& attempt, int bank) {
    const uint64_t node_before = read_node(bank, 0, 2, false);
    const uint32_t trees_before = tb_.read(tree::trees_address(bank)).rdata;
    const uint32_t status_before = status();
    tb_.bench.check(attempt(), "%s: accepted", what);
    tb_.bench.check(read_node(bank, 0, 2, false) == node_before, "%s: node changed", what);
    tb_.bench.check(tb_.read(tree::trees_address(bank)).rdata == trees_before,
                    "%s: tree count changed", what);
    tb_.bench.check(status() == (status_before | status_failed(bank)),
                    "%s: status %02x, expected the failed flag on %02x", what, status(),
                    status_before);
    tb_.expect_write(tree::kCtrl, tree::command(tree::kClear, bank), false, "CLEAR");
  }

  // Every table write to a locked bank is refused without the failed flag
  void locked(int bank, const char* why) {
    const uint32_t before = status();
    const uint32_t trees_before = tb_.read(tree::trees_address(bank)).rdata;
    tb_.expect_write(tree::node_address(bank, 0, 1, false), 0, true, why);
    tb_.expect_write(tree::node_address(bank, 0, 1, true), 0, true, why);
    tb_.expect_write(tree::trees_address(bank), 2, true, why);
    tb_.expect_write(tree::neutron_address(bank), 7, true, why);
    tb_.expect_write(tree::gamma_address(bank), 7, true, why);
    tb_.expect_read(tree::node_address(bank, 0, 0, false), true, why);
    tb_.expect_read(tree::node_address(bank, 5, 31, true), true, why);
    tb_.expect_write(tree::kCtrl, tree::command(tree::kValidate, bank), true, why);
    tb_.expect_write(tree::kCtrl, tree::command(tree::kClear, bank), true, why);
    tb_.bench.check(status() == before, "%s: status changed from %02x", why, before);
    tb_.bench.check(tb_.read(tree::trees_address(bank)).rdata == trees_before,
                    "%s: tree count changed", why);
  }

  void run() {
    reset_state();
    refusals();
    validate_rules();
    swap_rules();
    held_bank();
    swap_at_trigger();
    register_map();
    reset_in_traffic();
  }

 private:
  void reset_state() {
    tb_.bench.check(status() == 0, "TREE_STATUS after reset");
    tb_.bench.check(tb_.read(tree::kFaults).rdata == 0, "TREE_FAULTS after reset");
    for (int bank = 0; bank < 2; ++bank)
      tb_.bench.check(tb_.read(tree::trees_address(bank)).rdata == 0, "tree count after reset");

    // Bank 0 is active from reset, so it refuses writes and sets no failed flag
    locked(0, "active bank after reset");
    tb_.expect_write(tree::kCtrl, tree::command(tree::kSwap, 0), true, "SWAP to an invalid bank");

    // A bank whose count is still 0 from reset does not validate
    tb_.bench.check(!tb_.write_node(1, 0, 0, small_forest().node[0][0]), "root write refused");
    tb_.expect_write(tree::kCtrl, tree::command(tree::kValidate, 1), true, "VALIDATE with count 0");
    tb_.expect_write(tree::kCtrl, tree::command(tree::kClear, 1), false, "CLEAR");
  }

  void refusals() {
    const int bank = 1;
    const uint64_t good = kp::node_threshold(1, -3, kp::child_node(4), kp::child_leaf(9));
    tb_.expect_write(tree::trees_address(bank), 2, false, "tree count 2");
    tb_.bench.check(!tb_.write_node(bank, 0, 2, good), "good node refused");
    tb_.bench.check(read_node(bank, 0, 2, false) == good, "node read-back");

    auto node = [this, bank](int index, uint64_t word) {
      return [this, bank, index, word]() { return tb_.write_node(bank, 0, index, word); };
    };
    auto low_only = [this, bank]() {
      return tb_.write(tree::node_address(bank, 0, 31, false), 0x1234).error;
    };
    auto trees = [this, bank](uint32_t count) {
      return [this, bank, count]() { return tb_.write(tree::trees_address(bank), count).error; };
    };
    refused_on_free_bank("node 31, low word", low_only, bank);
    refused_on_free_bank("node 31", node(31, kp::node_leaf(kp::child_leaf(1))), bank);
    refused_on_free_bank("TYPE 3", node(2, word_with(good, 62, 2, 3)), bank);
    refused_on_free_bank("TRUE kind 3", node(2, word_with(good, 50, 2, 3)), bank);
    refused_on_free_bank("FALSE kind 3", node(2, word_with(good, 40, 2, 3)), bank);
    refused_on_free_bank("TRUE index equal", node(2, word_with(good, 42, 10, 2)), bank);
    refused_on_free_bank("TRUE index lower", node(2, word_with(good, 42, 10, 1)), bank);
    refused_on_free_bank("FALSE index lower", node(2, word_with(good, 32, 10, 0)), bank);
    refused_on_free_bank("TRUE index 31", node(2, word_with(good, 42, 10, 31)), bank);
    refused_on_free_bank("RATIO FALSE index 31",
                         node(2, kp::node_ratio(0, 1, 1, 1, kp::child_leaf(0), kp::child_node(31))),
                         bank);
    refused_on_free_bank("LEAF with a node TRUE", node(2, kp::node_leaf(kp::child_node(5))), bank);
    refused_on_free_bank("LEAF with TRUE kind 3", node(2, word_with(0, 62, 2, 2) | 0x3FFull << 42),
                         bank);
    refused_on_free_bank("tree count 0", trees(0), bank);
    refused_on_free_bank("tree count 9", trees(9), bank);
    refused_on_free_bank("tree count 15", trees(15), bank);

    // Limits that are accepted
    tb_.bench.check(!tb_.write_node(bank, 0, 29, word_with(good, 42, 10, 30)), "child 30 refused");
    const uint64_t leaf_false_ignored = kp::node_leaf(kp::child_leaf(3)) | 0x3FFull << 32;
    tb_.bench.check(!tb_.write_node(bank, 0, 30, leaf_false_ignored), "LEAF FALSE field checked");
    tb_.bench.check(read_node(bank, 0, 30, false) == leaf_false_ignored, "LEAF read-back");
    tb_.bench.check(read_node(bank, 0, 31, false) == 0, "node 31 reads 0");
    tb_.expect_write(tree::trees_address(bank), 8, false, "tree count 8");
    tb_.expect_write(tree::trees_address(bank), 1, false, "tree count 1");
    tb_.bench.check(tb_.read(tree::trees_address(bank)).rdata == 1, "tree count read-back");
    tb_.expect_write(tree::neutron_address(bank), 0xFFFF8000u, false, "NEUTRON_THR");
    tb_.bench.check(tb_.read(tree::neutron_address(bank)).rdata == 0x8000, "NEUTRON_THR field");
    tb_.bench.check((status() & status_failed(bank)) == 0, "failed flag without a refusal");
  }

  void validate_rules() {
    const int bank = 1;
    auto validate = [this, bank](bool error, const char* what) {
      tb_.expect_write(tree::kCtrl, tree::command(tree::kValidate, bank), error, what);
    };
    tb_.expect_write(tree::kCtrl, tree::command(tree::kClear, bank), false, "CLEAR");
    tb_.expect_write(tree::trees_address(bank), 2, false, "tree count 2");
    validate(true, "VALIDATE without roots");
    tb_.write_node(bank, 0, 0, kp::node_threshold(0, 0, kp::child_node(5), kp::child_leaf(1)));
    tb_.write_node(bank, 1, 0, kp::node_leaf(kp::child_leaf(2)));
    validate(true, "VALIDATE with a referenced node missing");
    tb_.write_node(bank, 0, 5, kp::node_leaf(kp::child_leaf(3)));

    // Trees at or above the count are not checked
    tb_.write_node(bank, 2, 0, kp::node_threshold(0, 0, kp::child_node(9), kp::child_leaf(1)));
    validate(false, "VALIDATE of a complete bank");
    tb_.bench.check(status() == status_valid(bank), "valid flag after VALIDATE");

    // An accepted write makes a valid bank loading
    tb_.expect_write(tree::gamma_address(bank), 4, false, "GAMMA_THR");
    tb_.bench.check(status() == 0, "bank still valid after a write");
    validate(false, "VALIDATE again");

    // A failed bank stays refused until CLEAR, which also empties the masks
    tb_.expect_write(tree::node_address(bank, 3, 31, true), 0, true, "node 31");
    // The refused write changed nothing, so the bank stays valid
    tb_.bench.check(status() == (status_valid(bank) | status_failed(bank)), "failed flag");
    validate(true, "VALIDATE of a failed bank");
    tb_.bench.check(status() == (status_valid(bank) | status_failed(bank)), "refused VALIDATE");
    tb_.expect_write(tree::kCtrl, tree::command(tree::kClear, bank), false, "CLEAR");
    tb_.bench.check(status() == 0, "status after CLEAR");
    validate(true, "VALIDATE after CLEAR");
    tb_.load_bank(bank, small_forest());
  }

  void swap_rules() {
    tb_.bench.check(tb_.swap(), "SWAP to a valid bank");
    tb_.bench.check(status() == (kStatusActive | status_valid(1) | status_held(0)),
                    "status after SWAP");
    tb_.expect_write(tree::neutron_address(0), 3, true, "write to the old bank after SWAP");
    tb_.idle(int(tree::kSwapHold));
    tb_.bench.check(status() == (kStatusActive | status_valid(1)), "status after the hold");
    locked(1, "active bank");
    tb_.load_bank(0, small_forest());
    tb_.bench.check(status() == (kStatusActive | status_valid(0) | status_valid(1)),
                    "both banks valid");
  }

  int32_t features_[tree::kFeatures] = {20, 1, 2, 3, 4, 5, 6, 7};

  void finish_slot(int slot) {
    tb_.finalize(slot, 0xFF);
    tb_.close(slot, false);
    tb_.step();
    while (!tb_.slots[slot].done) tb_.step();
    tb_.release(slot);
    tb_.step();
  }

  void held_bank() {
    // Slot 5 holds bank 1 after the swap to bank 0
    tb_.trigger(5, features_);
    tb_.step();
    tb_.bench.check(tb_.swap(), "SWAP to bank 0");
    tb_.bench.check((tb_.dut->tree_bank >> 5 & 1) == 1, "slot 5 latched bank 1");
    tb_.bench.check(status() == (status_valid(0) | status_valid(1) | status_held(1)),
                    "status with bank 1 held");
    locked(1, "held bank");
    finish_slot(5);
    tb_.bench.check(tb_.slots[5].cls == kp::kNeutron, "slot 5 class %d", tb_.slots[5].cls);

    // A read returns the status as of its completing edge
    tb_.idle(int(tree::kSwapHold));
    const uint32_t idle_status = status_valid(0) | status_valid(1);
    const tree::Access late = tb_.access(false, tree::kStatus, 0, [this]() {
      tb_.trigger(10, features_);
    });
    tb_.bench.check(tb_.bank_status(late) == idle_status,
                    "status read with a trigger at its completing edge: %02x", late.rdata);
    finish_slot(10);
    const tree::Access early = tb_.access(false, tree::kStatus, 0, nullptr, [this]() {
      tb_.trigger(10, features_);
    });
    tb_.bench.check(early.waits > 0 && tb_.bank_status(early) == (idle_status | status_held(0)),
                    "status read with a trigger at its first edge: %02x", early.rdata);
    finish_slot(10);

    // Released, the old bank is free again
    tb_.bench.check(status() == (status_valid(0) | status_valid(1)), "status after release");
    tb_.expect_write(tree::neutron_address(1), 2, false, "write after release");
    tb_.image[1].neutron_thr = 2;
    tb_.expect_write(tree::kCtrl, tree::command(tree::kValidate, 1), false, "VALIDATE");
  }

  void swap_at_trigger() {
    // The slot triggers of slots 6 and 7 stand for triggers at the edge of
    // the SWAP and at the edge after it
    const int old_bank = tb_.active;
    tb_.swap();
    tb_.idle(int(tree::kTriggerLag) - 1);
    tb_.trigger(6, features_);
    tb_.step();
    tb_.trigger(7, features_);
    tb_.step();
    tb_.bench.check(int(tb_.dut->tree_bank >> 6 & 1) == old_bank, "trigger at the SWAP edge");
    tb_.bench.check(int(tb_.dut->tree_bank >> 7 & 1) == (old_bank ^ 1), "trigger after SWAP");

    // A write to the inactive bank in the cycle a trigger latches the active one
    finish_slot(6);
    tb_.idle(int(tree::kSwapHold));
    const int inactive = tb_.active ^ 1;
    const tree::Access result =
        tb_.write(tree::gamma_address(inactive), 5, [this]() { tb_.trigger(8, features_); });
    tb_.bench.check(!result.error, "write at a trigger of the other bank refused");
    tb_.bench.check(int(tb_.dut->tree_bank >> 8 & 1) == tb_.active, "slot 8 bank");
    tb_.valid[inactive] = false;
    tb_.image[inactive].gamma_thr = 5;
    finish_slot(7);
    finish_slot(8);
    tb_.expect_write(tree::kCtrl, tree::command(tree::kValidate, inactive), false, "VALIDATE");
    tb_.valid[inactive] = true;
  }

  void register_map() {
    tb_.bench.check(tb_.read(0x10800).rdata == 0 && !tb_.read(0x10800).error, "0x10800");
    tb_.expect_write(0x10800 | 0x1000u * uint32_t(tb_.active ^ 1), 5, false, "write to a hole");
    tb_.expect_read(0x1200C, false, "0x1200C");
    tb_.expect_read(0x12030, false, "0x12030");
    tb_.bench.check(tb_.read(tree::kCtrl).rdata == 0, "TREE_CTRL reads 0");
    const uint32_t before = status();
    tb_.expect_write(tree::kStatus, 0xFF, false, "write to TREE_STATUS");
    tb_.expect_write(tree::kFaults, 0xFF, false, "write to TREE_FAULTS");
    tb_.bench.check(status() == before, "TREE_STATUS written");
    tb_.bench.check(tb_.read(tree::kFaults).rdata == 0, "TREE_FAULTS written");
    tb_.expect_read(0x13000, true, "read outside the tree space");
    tb_.expect_write(0x13000, 0, true, "write outside the tree space");
  }

  // Reset with slots busy and an access in the first cycle after it
  void reset_in_traffic() {
    for (int slot = 0; slot < 6; ++slot) tb_.trigger(slot, features_);
    tb_.step();
    tb_.finalize(0, 0xFF);
    tb_.close(0, false);
    tb_.idle(3);
    tb_.reset(2);
    const tree::Access first = tb_.read(tree::kStatus);
    tb_.bench.check(first.rdata == 0 && !first.error, "first access after reset: %08x",
                    first.rdata);
    tb_.bench.check(tb_.dut->tree_done == 0, "done after reset");
    locked(0, "active bank after a second reset");
  }

  TreeBench& tb_;
};

}  // namespace

int main(int argc, char** argv) {
  TreeBench tb(argc, argv, "tree_load", 200000);
  LoadTest test(tb);
  test.run();
  return tb.bench.finish();
}
