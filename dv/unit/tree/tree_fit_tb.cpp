// Fit tables and feature indices 8 to 15: settings, weights, broadcast, the
// CLEAR walk and VALIDATE with FIT, against the rules of section Load rules
#include <vector>

#include "tree_bench.h"

namespace {

using tree::Access;
using tree::FitChannels;
using tree::TreeBench;

constexpr int kChannels = tree::kChannels;
constexpr int kPhases = 4;
constexpr int kEntries = 128;
constexpr uint32_t kStatusActive = 1u << 0;

uint32_t status_valid(int bank) { return 1u << (1 + bank); }
uint32_t status_held(int bank) { return 1u << (3 + bank); }
uint32_t status_failed(int bank) { return 1u << (5 + bank); }

uint32_t weight_address(int bank, int channel, int phase, int entry) {
  return 0x20000u + 0x8000u * bank + 0x800u * channel + 0x200u * phase + 4u * entry;
}
uint32_t weight_all_address(int bank, int phase, int entry) {
  return 0x30000u + 0x1000u * bank + 0x200u * phase + 4u * entry;
}
uint32_t setting_address(int bank, int channel) { return 0x32000u + 0x100u * bank + 4u * channel; }
uint32_t setting_all_address(int bank) { return 0x32040u + 0x100u * bank; }

uint32_t setting_word(bool on, int start, int length) {
  return (on ? 1u << 31 : 0u) | (uint32_t(length) & 0xFFu) << 16 | (uint32_t(start) & 0xFFFu);
}

// The window rule of a fit setting write
bool window_refused(uint32_t word) {
  const int start = int32_t(word << 20) >> 20;
  const int length = int(word >> 16 & 0xFF);
  const bool on = word >> 31 != 0;
  if (start < -64 || start > 1023 || length > 128) return true;
  return on && (length == 0 || start + length - 1 > 1023);
}

// FIT, FIT_LEN and FIT_START are stored, the other bits read 0
uint32_t stored(uint32_t word) { return word & 0x80FF0FFFu; }

// The setting as the channels see it: {FIT, FIT_LEN, FIT_START}
uint32_t packed(uint32_t word) {
  return (word >> 31) << 20 | (word >> 16 & 0xFF) << 12 | (word & 0xFFF);
}

// Fit region addresses that name no register
const uint32_t kBadAddresses[] = {0x30800, 0x30FFC, 0x31800, 0x31FFC, 0x32044, 0x3207C,
                                  0x32080, 0x320FC, 0x32144, 0x32200, 0x32FFC, 0x33000,
                                  0x34000, 0x3FFFC};

class FitTest {
 public:
  explicit FitTest(TreeBench& tb) : tb_(tb) { forget(); }

  void run() {
    reset_state();
    feature_indices();
    fit_forest();
    if (!TB_ENABLE_FIT) {
      without_fit();
      return;
    }
    settings();
    broadcast();
    weights();
    locked();
    walk(0);
    walk(1);
    waits_in_walk();
    validate_rule();
    reset_in_walk();
  }

 private:
  // Model of both banks, from the rules of section Load rules
  struct Bank {
    bool valid = false;
    bool failed = false;
    uint32_t setting[kChannels] = {};
    uint32_t weight[kChannels][FitChannels::kWords] = {};
    bool known[kChannels][FitChannels::kWords] = {};
  };

  void forget() {
    for (auto& bank : banks_) {
      bank.valid = bank.failed = false;
      for (auto& word : bank.setting) word = 0;
    }
  }

  int free_bank() const { return tb_.active ^ 1; }
  static const char* name() { return TB_ENABLE_FIT ? "tree_fit" : "tree_fit_off"; }

  void wait_free(int bank) {
    while (tb_.held(bank)) tb_.step();
  }

  // TREE_STATUS against the model, fit bits by the bench's walk model
  void check_status(const char* what) {
    const Access result = tb_.read(tree::kStatus);
    uint32_t expected = tb_.active ? kStatusActive : 0u;
    for (int bank = 0; bank < 2; ++bank) {
      if (banks_[bank].valid) expected |= status_valid(bank);
      if (tb_.held(bank)) expected |= status_held(bank);
      if (banks_[bank].failed) expected |= status_failed(bank);
    }
    const uint32_t bits = tb_.bank_status(result);
    tb_.bench.check(!result.error && bits == expected, "%s: TREE_STATUS %02x, expected %02x", what,
                    bits, expected);
  }

  // The fit_setting output, FIT cleared in a bank that is not valid
  void check_outputs(const char* what) {
    const kp::Bits bits = kp::get(tb_.dut->fit_setting, 2 * kChannels * 21);
    for (int channel = 0; channel < kChannels; ++channel)
      for (int bank = 0; bank < 2; ++bank) {
        uint32_t value = 0;
        for (int i = 0; i < 21; ++i) {
          const int bit = (2 * channel + bank) * 21 + i;
          value |= (bits[size_t(bit / 32)] >> (bit % 32) & 1u) << i;
        }
        uint32_t expected = TB_ENABLE_FIT ? packed(banks_[bank].setting[channel]) : 0u;
        if (!banks_[bank].valid) expected &= ~(1u << 20);
        tb_.bench.check(value == expected, "%s: fit_setting of channel %d bank %d %06x, expected %06x",
                        what, channel, bank, value, expected);
      }
  }

  // A table write of the fit region: outcome, failed flag, loading, stored
  // value and what reached the channels
  bool fit_write(uint32_t address, uint32_t data, const char* what) {
    int bank = 0;
    int channel = -1;
    unsigned entry = 0;
    bool setting = false;
    const bool known = decode(address, bank, channel, entry, setting);
    const bool locked = bank == tb_.active || tb_.held(bank);
    const bool refused = !TB_ENABLE_FIT || !known || locked || (setting && window_refused(data));
    const size_t logged = tb_.fit.log.size();
    const Access result = tb_.write(address, data);
    tb_.bench.check(result.error == refused, "%s: write %08x to %05x, PSLVERR %d, expected %d", what,
                    data, address, result.error, refused);
    if (TB_ENABLE_FIT && known && refused && !locked) banks_[bank].failed = true;
    if (TB_ENABLE_FIT && known && !refused) {
      banks_[bank].valid = false;
      tb_.valid[bank] = false;
      for (int c = 0; c < kChannels; ++c) {
        if (channel >= 0 && c != channel) continue;
        if (setting) {
          banks_[bank].setting[c] = stored(data);
        } else {
          banks_[bank].weight[c][entry] = data;
          banks_[bank].known[c][entry] = true;
        }
      }
    }

    // An accepted weight write reaches the channels in the cycle after it
    // completes, and nothing else does but the walk it may have waited for
    tb_.step();
    const bool weight = !setting && known && !refused;
    std::vector<FitChannels::Write> writes;
    for (size_t i = logged; i < tb_.fit.log.size(); ++i)
      if (!tb_.fit.log[i].clear) writes.push_back(tb_.fit.log[i]);
    tb_.bench.check(writes.size() == (weight ? 1u : 0u), "%s: %zu host writes for one access", what,
                    writes.size());
    if (weight && writes.size() == 1) {
      const FitChannels::Write& write = writes.back();
      const uint32_t valid = channel < 0 ? 0xFFFFu : 1u << channel;
      tb_.bench.check(write.edge == result.edge + 1 && !write.clear && write.valid == valid &&
                          write.bank == bank && write.addr == entry && write.data == data,
                      "%s: host write at edge %" PRIu64 " to %04x bank %d address %03x data %08x",
                      what, write.edge, write.valid, write.bank, write.addr, write.data);
    }
    return result.error;
  }

  // A read of the fit region against the model; returns the waits
  int fit_read(uint32_t address, const char* what) {
    int bank = 0;
    int channel = -1;
    unsigned entry = 0;
    bool setting = false;
    const bool known = decode(address, bank, channel, entry, setting);
    const bool refused = !TB_ENABLE_FIT || !known;
    const uint64_t reads = tb_.fit.reads;
    const Access result = tb_.read(address);
    tb_.bench.check(result.error == refused, "%s: read of %05x, PSLVERR %d, expected %d", what,
                    address, result.error, refused);
    uint32_t expected = 0;
    bool checked = true;
    if (!refused && channel >= 0) {
      if (setting) {
        expected = banks_[bank].setting[channel];
      } else {
        expected = banks_[bank].weight[channel][entry];
        checked = banks_[bank].known[channel][entry];
      }
    }
    if (checked)
      tb_.bench.check(result.rdata == expected, "%s: %05x reads %08x, expected %08x", what, address,
                      result.rdata, expected);
    const bool weight = !refused && !setting && channel >= 0;
    tb_.bench.check(tb_.fit.reads == reads + (weight ? 1u : 0u), "%s: %" PRIu64 " host reads", what,
                    tb_.fit.reads - reads);
    return result.waits;
  }

  // Register of a fit region address, from section Fit registers
  static bool decode(uint32_t address, int& bank, int& channel, unsigned& entry, bool& setting) {
    channel = -1;
    setting = false;
    if (address >= 0x20000 && address < 0x30000) {
      bank = int(address >> 15 & 1);
      channel = int(address >> 11 & 0xF);
      entry = address >> 2 & 0x1FF;
      return true;
    }
    for (int b = 0; b < 2; ++b) {
      bank = b;
      const uint32_t all = weight_all_address(b, 0, 0);
      if (address >= all && address < all + 0x800) {
        entry = (address - all) >> 2;
        return true;
      }
      if (address == setting_all_address(b)) {
        setting = true;
        return true;
      }
      for (int c = 0; c < kChannels; ++c)
        if (address == setting_address(b, c)) {
          setting = true;
          channel = c;
          return true;
        }
    }
    return false;
  }

  void clear(int bank) {
    const bool refused = bank == tb_.active || tb_.held(bank);
    tb_.expect_write(tree::kCtrl, tree::command(tree::kClear, bank), refused, "CLEAR");
    if (refused) return;
    banks_[bank].valid = false;
    tb_.valid[bank] = false;
    clear_model(bank);
  }

  // A bank with one tree, whose root is a leaf, so that it validates
  void minimal_tables(int bank) {
    tb_.expect_write(tree::trees_address(bank), 1, false, "tree count 1");
    tb_.bench.check(!tb_.write_node(bank, 0, 0, kp::node_leaf(kp::child_leaf(1))), "root refused");
    banks_[bank].valid = false;
    tb_.valid[bank] = false;
  }

  void validate(int bank, bool expect_error, const char* what) {
    tb_.expect_write(tree::kCtrl, tree::command(tree::kValidate, bank), expect_error, what);
    if (!expect_error) {
      banks_[bank].valid = true;
      tb_.valid[bank] = true;
    }
  }

  void load(int bank, const kp::ForestBank& forest) {
    tb_.load_bank(bank, forest);
    clear_model(bank);
    banks_[bank].valid = true;
  }

  // What a CLEAR leaves in the model, also after the one inside load_bank
  void clear_model(int bank) {
    banks_[bank].failed = false;
    if (!TB_ENABLE_FIT) return;
    for (int c = 0; c < kChannels; ++c) {
      banks_[bank].setting[c] = 0;
      for (int i = 0; i < FitChannels::kWords; ++i) {
        banks_[bank].weight[c][i] = 0;
        banks_[bank].known[c][i] = true;
      }
    }
  }

  void swap() {
    tb_.bench.check(tb_.swap(), "SWAP refused");
    tb_.idle(int(tree::kSwapHold));
  }

  void reset_state() {
    check_status("after reset");
    check_outputs("after reset");
    for (int bank = 0; bank < 2; ++bank) {
      for (int channel = 0; channel < kChannels; ++channel)
        fit_read(setting_address(bank, channel), "setting after reset");
      fit_read(setting_all_address(bank), "broadcast setting");
      fit_read(weight_all_address(bank, 3, 127), "broadcast weight");
      fit_read(weight_address(bank, 15, 3, 127), "weight from power-up");
    }
    for (uint32_t address : kBadAddresses) {
      fit_read(address, "address that names no register");
      fit_write(address, 0xFFFFFFFFu, "address that names no register");
    }
    check_status("after the bad addresses");
    tb_.bench.check(tb_.fit.log.empty(), "host writes after reset");
  }

  // Node words naming features 8 to 15, on a free bank
  void feature_indices() {
    const int bank = free_bank();
    const uint64_t threshold = kp::node_threshold(0, 5, kp::child_leaf(1), kp::child_leaf(-1));
    const uint64_t ratio = kp::node_ratio(0, 0, 2, 3, kp::child_leaf(1), kp::child_leaf(-1));
    const uint64_t leaf = kp::node_leaf(kp::child_leaf(4));
    struct Case {
      uint64_t word;
      bool refused;
    };
    std::vector<Case> cases;
    for (int index = 8; index < 16; ++index) {
      cases.push_back({tree::with_features(threshold, index, 15), index > 11});
      cases.push_back({tree::with_features(ratio, index, 8 + index % 4), index > 11});
      cases.push_back({tree::with_features(ratio, 11 - index % 4, index), index > 11});
      cases.push_back({tree::with_features(leaf, index, index), false});
    }
    clear(bank);
    for (const Case& entry : cases) {
      const bool error = tb_.write_node(bank, 2, 7, entry.word);
      tb_.bench.check(error == entry.refused, "node word %016" PRIx64 ": PSLVERR %d", entry.word,
                      error);
      if (error) {
        banks_[bank].failed = true;
        check_status("refused feature index");
        clear(bank);
        continue;
      }
      const uint32_t low = tb_.expect_read(tree::node_address(bank, 2, 7, false), false, "low word");
      const uint32_t high = tb_.expect_read(tree::node_address(bank, 2, 7, true), false, "high word");
      tb_.bench.check((uint64_t(high) << 32 | low) == entry.word, "node word %016" PRIx64
                      " reads %08x%08x", entry.word, high, low);
    }
    check_status("feature indices");
  }

  // Trees on the four fit features, final only after the gate features
  void fit_forest() {
    kp::ForestBank forest{};
    forest.trees = 3;
    forest.neutron_thr = 3;
    forest.gamma_thr = -3;
    forest.node[0][0] = tree::with_features(
        kp::node_threshold(0, 100, kp::child_reject(), kp::child_node(1)), 11, 0);
    forest.node[0][1] = tree::with_features(
        kp::node_ratio(0, 0, 4, 1, kp::child_leaf(3), kp::child_leaf(-3)), 9, 8);
    forest.node[1][0] = tree::with_features(
        kp::node_threshold(0, 5000, kp::child_leaf(2), kp::child_leaf(-2)), 10, 0);
    forest.node[2][0] = kp::node_threshold(0, 0, kp::child_node(2), kp::child_leaf(-1));
    forest.node[2][2] = tree::with_features(
        kp::node_ratio(0, 0, 7, 5, kp::child_leaf(1), kp::child_leaf(0)), 1, 11);
    const int bank = free_bank();
    wait_free(bank);
    load(bank, forest);
    swap();

    // Four slots at a time, each with its fit features final 0 to 24 cycles
    // after its gate features, and its close up to 8 cycles after the last
    struct Plan {
      uint64_t gates = 0;
      uint64_t fit = 0;
      uint64_t close = 0;
      bool open = false;
    };
    Plan plans[4];
    int started = 0;
    int events = 0;
    uint64_t classes[4] = {};
    while (events < 160) {
      for (int i = 0; i < 4; ++i) {
        const int slot = 2 * i + 8;
        Plan& plan = plans[i];
        const uint64_t now = tb_.bench.cycle();
        if (!plan.open && !tb_.slots[slot].busy && started < 160) {
          // Without the fit the top level gives 0, final from the trigger
          int32_t features[tree::kFeatures] = {};
          for (int f = 0; f < 8; ++f) features[f] = int32_t(tb_.bench.below(2000)) - 200;
          if (TB_ENABLE_FIT) {
            features[8] = int32_t(tb_.bench.below(4000)) - 500;
            features[9] = tb_.bench.chance(10) ? 0 : int32_t(tb_.bench.below(1000)) - 100;
            features[10] = int32_t(tb_.bench.below(10000));
            features[11] = tb_.bench.chance(20) ? 100 : int32_t(tb_.bench.below(200)) - 50;
          }
          tb_.trigger(slot, features, TB_ENABLE_FIT ? 0 : tree::kFitFinal);
          ++started;
          plan.gates = now + 1 + tb_.bench.below(20);
          plan.fit = plan.gates + tb_.bench.below(25);
          plan.close = plan.fit + tb_.bench.below(9);
          plan.open = true;
          continue;
        }
        if (!plan.open) continue;
        if (now == plan.gates) tb_.finalize(slot, 0xFF);
        if (now == plan.fit) tb_.finalize(slot, tree::kFitFinal);
        if (now == plan.close) tb_.close(slot, false);
        if (now > plan.close && tb_.slots[slot].done) {
          ++classes[tb_.slots[slot].cls];
          tb_.release(slot);
          plan.open = false;
          ++events;
        }
      }
      tb_.step();
    }
    std::printf("%s: fit forest classes gamma %" PRIu64 ", neutron %" PRIu64
                ", ambiguous %" PRIu64 ", reject %" PRIu64 "\n", name(),
                classes[0], classes[1], classes[2], classes[3]);
    if (TB_ENABLE_FIT)
      for (int cls = 0; cls < 4; ++cls)
        tb_.bench.check(classes[cls] > 5, "class %d seen %" PRIu64 " times", cls, classes[cls]);
  }

  // Window rules, read-back, the failed flag and loading of a valid bank
  void settings() {
    const int bank = free_bank();
    wait_free(bank);
    clear(bank);
    const int starts[] = {-2048, -65, -64, -63, -1, 0, 1, 500, 895, 896, 897, 1022, 1023, 1024, 2047};
    const int lengths[] = {0, 1, 2, 64, 127, 128, 129, 255};
    int accepted = 0;
    int refused = 0;
    for (int round = 0; round < 120; ++round) {
      const int channel = int(tb_.bench.below(kChannels));
      const int start = starts[tb_.bench.below(sizeof starts / sizeof starts[0])];
      const int length = lengths[tb_.bench.below(sizeof lengths / sizeof lengths[0])];
      uint32_t word = setting_word(tb_.bench.chance(60), start, length);
      if (tb_.bench.chance(30)) word |= uint32_t(tb_.bench.random()) & 0x7F00F000u;
      if (fit_write(setting_address(bank, channel), word, "setting")) {
        ++refused;
        check_status("refused setting");
        fit_read(setting_address(bank, channel), "setting after a refusal");
        clear(bank);
      } else {
        ++accepted;
        fit_read(setting_address(bank, channel), "setting read-back");
      }
    }
    tb_.bench.check(accepted > 30 && refused > 30, "settings: %d accepted, %d refused", accepted,
                    refused);
    check_outputs("settings");

    // The examples of section Fit registers
    tb_.bench.check(!fit_write(setting_address(bank, 4), 0x80800FF8u, "FIT_LEN 128 from -8"),
                    "0x80800FF8 refused");
    tb_.bench.check(fit_write(setting_address(bank, 4), 0x80800384u, "FIT_END 1027"),
                    "0x80800384 accepted");
    clear(bank);
    tb_.bench.check(!fit_write(setting_address(bank, 4), 0x00000384u, "FIT clear past 1023"),
                    "0x00000384 refused");
    fit_read(setting_address(bank, 4), "0x00000384 read-back");

    // An accepted fit write makes a valid bank loading
    minimal_tables(bank);
    validate(bank, false, "VALIDATE with FIT clear");
    check_status("validated");
    fit_write(setting_address(bank, 9), setting_word(true, -64, 128), "setting of a valid bank");
    check_status("setting of a valid bank");
    validate(bank, false, "VALIDATE after a setting write");
    fit_write(weight_address(bank, 2, 1, 5), 0x12345678u, "weight of a valid bank");
    check_status("weight of a valid bank");
    validate(bank, false, "VALIDATE after a weight write");
    check_outputs("valid bank with FIT");
  }

  void broadcast() {
    const int bank = free_bank();
    wait_free(bank);
    const uint32_t word = setting_word(true, 20, 96);
    fit_write(setting_all_address(bank), word, "broadcast setting");
    for (int channel = 0; channel < kChannels; ++channel)
      fit_read(setting_address(bank, channel), "broadcast setting read-back");
    check_outputs("broadcast setting");
    const bool refused = fit_write(setting_all_address(bank), setting_word(true, 1000, 30),
                                   "broadcast setting past 1023");
    tb_.bench.check(refused, "broadcast setting past 1023 accepted");
    for (int channel = 0; channel < kChannels; ++channel)
      fit_read(setting_address(bank, channel), "setting after a refused broadcast");
    check_status("refused broadcast");
    clear(bank);

    for (int round = 0; round < 20; ++round) {
      const int phase = int(tb_.bench.below(kPhases));
      const int entry = int(tb_.bench.below(kEntries));
      fit_write(weight_all_address(bank, phase, entry), uint32_t(tb_.bench.random()),
                "broadcast weight");
      const int channel = int(tb_.bench.below(kChannels));
      fit_read(weight_address(bank, channel, phase, entry), "broadcast weight read-back");
      fit_read(weight_all_address(bank, phase, entry), "broadcast weight register");
    }
    check_memories("broadcast weights");
  }

  // Every channel's memory against the model, where the model knows it
  void check_memories(const char* what) {
    int wrong = 0;
    for (int bank = 0; bank < 2; ++bank)
      for (int channel = 0; channel < kChannels; ++channel)
        for (int i = 0; i < FitChannels::kWords; ++i)
          if (banks_[bank].known[channel][i] &&
              tb_.fit.memory[channel][bank][i] != banks_[bank].weight[channel][i])
            ++wrong;
    tb_.bench.check(wrong == 0, "%s: %d weight words differ from the model", what, wrong);
  }

  // Single writes, and reads that wait for a slow channel
  void weights() {
    const int bank = free_bank();
    wait_free(bank);
    int longest = 0;
    for (int round = 0; round < 80; ++round) {
      const int channel = int(tb_.bench.below(kChannels));
      const int phase = int(tb_.bench.below(kPhases));
      const int entry = int(tb_.bench.below(kEntries));
      fit_write(weight_address(bank, channel, phase, entry), uint32_t(tb_.bench.random()), "weight");
      const int read_bank = tb_.bench.chance(30) ? tb_.active : bank;
      const int delay = tb_.bench.chance(20) ? int(tb_.bench.below(200)) : int(tb_.bench.below(4));
      tb_.fit.read_delay[channel] = delay;
      const int waits = fit_read(weight_address(read_bank, channel, phase, entry), "weight read");
      tb_.bench.check(waits >= delay + 1 && waits <= delay + 3,
                      "weight read with ready after %d cycles took %d waits", delay, waits);
      longest = std::max(longest, waits);
      tb_.fit.read_delay[channel] = 0;
    }
    check_memories("weights");
    std::printf("%s: longest weight read %d waits\n", name(), longest);
  }

  // Fit writes to the active and a held bank are refused without the failed
  // flag, and reads of them are answered
  void locked_writes(int bank, const char* why) {
    const int channel = int(tb_.bench.below(kChannels));
    tb_.bench.check(fit_write(setting_address(bank, channel), setting_word(true, 0, 8), why),
                    "%s: setting accepted", why);
    tb_.bench.check(fit_write(setting_all_address(bank), 0, why), "%s: broadcast accepted", why);
    tb_.bench.check(fit_write(weight_address(bank, channel, 1, 2), 7, why), "%s: weight accepted",
                    why);
    tb_.bench.check(fit_write(weight_all_address(bank, 1, 2), 7, why),
                    "%s: broadcast weight accepted", why);
    fit_read(setting_address(bank, channel), why);
    fit_read(weight_address(bank, channel, 0, 0), why);
    check_status(why);
  }

  void locked() {
    locked_writes(tb_.active, "active bank");
    const int other = free_bank();
    wait_free(other);
    load(other, minimal_forest());
    const int32_t features[tree::kFeatures] = {1, 2, 3, 4, 5, 6, 7, 8};
    tb_.trigger(3, features);
    tb_.step();
    const int held = tb_.active;
    tb_.bench.check(tb_.swap(), "SWAP refused");
    locked_writes(held, "bank held after a swap");
    tb_.idle(int(tree::kSwapHold));
    locked_writes(held, "bank held by a slot");
    tb_.finalize(3, tree::kAllFinal);
    tb_.close(3, false);
    tb_.step();
    while (!tb_.slots[3].done) tb_.step();
    tb_.release(3);
    tb_.step();
    tb_.bench.check(!fit_write(setting_address(held, 0), setting_word(false, 5, 5), "released"),
                    "setting of the released bank refused");
    check_status("released bank");
  }

  static kp::ForestBank minimal_forest() {
    kp::ForestBank forest{};
    forest.trees = 1;
    forest.neutron_thr = 1;
    forest.gamma_thr = -1;
    forest.node[0][0] = kp::node_leaf(kp::child_leaf(1));
    return forest;
  }

  // Status reads from the CLEAR on; offset picks the parity of their edges
  void walk(int offset) {
    const int bank = free_bank();
    wait_free(bank);
    fit_write(setting_all_address(bank), setting_word(false, 3, 40), "setting before CLEAR");
    for (int i = 0; i < 8; ++i)
      fit_write(weight_address(bank, int(tb_.bench.below(kChannels)), int(tb_.bench.below(4)),
                               int(tb_.bench.below(kEntries))),
                uint32_t(tb_.bench.random()) | 1u, "weight before CLEAR");
    const size_t logged = tb_.fit.log.size();
    clear(bank);
    const uint64_t w = tb_.walk_edge;
    check_outputs("settings zeroed at once");
    tb_.idle(offset);
    bool saw_last = false;
    bool saw_cleared = false;
    while (tb_.bench.cycle() < w + tree::kWalkWords + 4) {
      const Access result = tb_.read(tree::kStatus);
      tb_.bank_status(result);
      tb_.bench.check(result.waits == 1, "status read waited %d cycles in a walk", result.waits);
      const bool walking = (result.rdata & tree::kStatusWalk) != 0;
      const bool cleared = (result.rdata & tree::status_cleared(bank)) != 0;
      if (result.edge == w + tree::kWalkWords) saw_last = walking;
      if (result.edge == w + tree::kWalkWords + 1) saw_cleared = cleared && !walking;
    }
    tb_.bench.check(offset == 0 ? saw_last : saw_cleared,
                    "no status read of WALK at edge w + 256 or of CLEARED at w + 257");

    // One write a cycle, addresses 0 to 255 of both memories of the bank
    int walk_writes = 0;
    for (size_t i = logged; i < tb_.fit.log.size(); ++i) {
      const FitChannels::Write& write = tb_.fit.log[i];
      tb_.bench.check(write.clear && write.valid == 0xFFFFu && write.bank == bank &&
                          write.edge == w + 1 + uint64_t(walk_writes) &&
                          write.addr == unsigned(walk_writes),
                      "walk write %d: edge w + %" PRId64 ", channels %04x, bank %d, address %02x",
                      walk_writes, int64_t(write.edge - w), write.valid, write.bank, write.addr);
      ++walk_writes;
    }
    tb_.bench.check(walk_writes == int(tree::kWalkWords), "%d walk writes", walk_writes);
    check_memories("after the walk");
    for (int channel = 0; channel < kChannels; ++channel)
      fit_read(setting_address(bank, channel), "setting after CLEAR");
    std::printf("%s: walk of bank %d, status at w + 256 %s, at w + 257 %s\n", name(), bank,
                saw_last ? "WALK" : "-", saw_cleared ? "CLEARED" : "-");
  }

  // What waits for a walk and what does not
  void waits_in_walk() {
    const int bank = free_bank();
    wait_free(bank);
    minimal_tables(bank);
    clear(bank);
    const uint64_t end = tb_.walk_edge + tree::kWalkWords;

    // Tree tables, status and the other bank's nodes are not delayed
    tb_.idle(20);
    tb_.bench.check(tb_.write(tree::trees_address(bank), 1).waits == 1, "count write waited");
    tb_.bench.check(!tb_.write_node(bank, 0, 0, kp::node_leaf(kp::child_leaf(2))), "root refused");
    tb_.bench.check(tb_.read(tree::node_address(bank, 0, 0, true)).waits <= 4, "node read waited");
    tb_.bench.check(tb_.read(tree::kStatus).waits == 1, "status read waited");
    tb_.bench.check(tb_.write(tree::kCtrl, 0).waits == 1, "command 0 waited");
    const Access swap = tb_.write(tree::kCtrl, tree::command(tree::kSwap, 0));
    tb_.bench.check(swap.waits == 1 && swap.error == !tb_.valid[bank], "SWAP in a walk");

    // A setting read in the walk completes at edge w + 257
    const Access setting = tb_.read(setting_address(bank, 0));
    tb_.bench.check(setting.edge >= end + 1 && setting.edge <= end + 2,
                    "setting read completed at edge w + %" PRId64, int64_t(setting.edge - end + 256));

    // Each of these waits, then is decided as usual
    clear(bank);
    uint64_t walk_end = tb_.walk_edge + tree::kWalkWords;
    tb_.idle(30);
    tb_.bench.check(!tb_.write_node(bank, 0, 0, kp::node_leaf(kp::child_leaf(3))), "root refused");
    const Access validate_access = tb_.write(tree::kCtrl, tree::command(tree::kValidate, bank));
    tb_.bench.check(validate_access.edge >= walk_end + 1 && validate_access.edge <= walk_end + 2,
                    "VALIDATE completed at edge w + %" PRId64,
                    int64_t(validate_access.edge - walk_end + 256));
    tb_.bench.check(!validate_access.error, "VALIDATE after the walk refused");
    banks_[bank].valid = true;
    tb_.valid[bank] = true;
    check_status("validated after the walk");

    clear(bank);
    walk_end = tb_.walk_edge + tree::kWalkWords;
    tb_.idle(50);
    const Access active_clear = tb_.write(tree::kCtrl, tree::command(tree::kClear, tb_.active));
    tb_.bench.check(active_clear.error && active_clear.edge >= walk_end + 1 &&
                        active_clear.edge <= walk_end + 2,
                    "CLEAR of the active bank in a walk: PSLVERR %d at edge w + %" PRId64,
                    active_clear.error, int64_t(active_clear.edge - walk_end + 256));

    clear(bank);
    walk_end = tb_.walk_edge + tree::kWalkWords;
    tb_.idle(10);
    const size_t logged = tb_.fit.log.size();
    fit_write(weight_address(bank, 6, 2, 9), 0xCAFEF00Du, "weight write in a walk");
    const FitChannels::Write& write = tb_.fit.log.back();
    tb_.bench.check(tb_.fit.log.size() > logged && !write.clear && write.edge > walk_end &&
                        write.edge <= walk_end + 3,
                    "weight write in a walk landed at edge w + %" PRId64,
                    int64_t(write.edge - walk_end + 256));

    clear(bank);
    tb_.idle(40);
    fit_read(setting_all_address(bank), "broadcast setting read in a walk");
    clear(bank);
    tb_.idle(40);
    tb_.fit.read_delay[4] = 5;
    const int waits = fit_read(weight_address(bank, 4, 0, 0), "weight read in a walk");
    tb_.bench.check(waits > 200, "weight read in a walk waited %d cycles", waits);
    tb_.fit.read_delay[4] = 0;
    check_memories("after the waits");
    check_status("after the waits");
  }

  // VALIDATE of a bank with FIT set needs a CLEAR since reset
  void validate_rule() {
    tb_.reset(3);
    forget();
    check_status("reset");
    const int bank = 1;
    minimal_tables(bank);
    fit_write(setting_address(bank, 5), setting_word(true, -8, 64), "FIT before any CLEAR");
    validate(bank, true, "VALIDATE with FIT before CLEAR");
    check_status("VALIDATE refused for FIT");
    fit_write(setting_address(bank, 5), setting_word(false, -8, 64), "FIT clear again");
    validate(bank, false, "VALIDATE with FIT clear, never cleared");
    check_status("validated without CLEAR");
    fit_write(setting_all_address(bank), setting_word(true, 0, 10), "FIT in every channel");
    validate(bank, true, "VALIDATE with FIT everywhere before CLEAR");

    clear(bank);
    tb_.idle(300);
    minimal_tables(bank);
    fit_write(setting_address(bank, 5), setting_word(true, -8, 64), "FIT after CLEAR");
    check_outputs("FIT of a loading bank");
    validate(bank, false, "VALIDATE with FIT after CLEAR");
    check_status("validated with FIT");
    check_outputs("FIT of a valid bank");

    // Bank 0 has not been cleared since reset
    swap();
    minimal_tables(0);
    fit_write(setting_address(0, 15), setting_word(true, 100, 1), "FIT on bank 0");
    validate(0, true, "VALIDATE of bank 0 before its CLEAR");
    check_status("bank 0 loading");
  }

  // Reset abandons the walk and clears CLEARED
  void reset_in_walk() {
    const int bank = free_bank();
    wait_free(bank);
    clear(bank);
    tb_.idle(100);
    tb_.reset(2);
    forget();
    const size_t logged = tb_.fit.log.size();
    const uint64_t reset_edge = tb_.bench.cycle();
    tb_.idle(300);
    for (size_t i = logged; i < tb_.fit.log.size(); ++i)
      tb_.bench.check(false, "host write at edge %" PRIu64 " after reset at %" PRIu64,
                      tb_.fit.log[i].edge, reset_edge);
    int walk_after_reset = 0;
    for (const auto& write : tb_.fit.log) walk_after_reset += write.clear && write.edge >= reset_edge;
    tb_.bench.check(walk_after_reset == 0, "%d walk writes after reset", walk_after_reset);
    check_status("after a reset in a walk");
  }

  // Without the fit: the region is refused, CLEAR runs no walk and VALIDATE
  // has no fit condition
  void without_fit() {
    const int bank = free_bank();
    wait_free(bank);
    const size_t logged = tb_.fit.log.size();
    clear(bank);
    minimal_tables(bank);
    const Access result = tb_.write(tree::kCtrl, tree::command(tree::kValidate, bank));
    tb_.bench.check(!result.error && result.waits == 1, "VALIDATE after CLEAR: PSLVERR %d, %d waits",
                    result.error, result.waits);
    banks_[bank].valid = true;
    tb_.valid[bank] = true;
    for (int channel = 0; channel < kChannels; channel += 5) {
      fit_write(setting_address(bank, channel), setting_word(true, 0, 4), "setting");
      fit_read(setting_address(bank, channel), "setting");
      fit_write(weight_address(bank, channel, 1, 1), 1, "weight");
      fit_read(weight_address(bank, channel, 1, 1), "weight");
    }
    fit_write(setting_all_address(bank), 0, "broadcast setting");
    fit_write(weight_all_address(bank, 0, 0), 0, "broadcast weight");
    tb_.idle(300);
    check_status("without the fit");
    check_outputs("without the fit");
    tb_.bench.check(tb_.fit.log.size() == logged && tb_.fit.reads == 0, "host port used");
  }

  TreeBench& tb_;
  Bank banks_[2];
};

}  // namespace

int main(int argc, char** argv) {
  TreeBench tb(argc, argv, TB_ENABLE_FIT ? "tree_fit" : "tree_fit_off", 400000);
  FitTest test(tb);
  test.run();
  return tb.bench.finish();
}
