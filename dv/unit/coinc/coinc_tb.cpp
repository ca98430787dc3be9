// Unit testbench of kp_coinc, against a reference written from the Coincidence section
#include <algorithm>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "../../../include/kp_regs.h"
#include "Vdut.h"
#include "kp_tb.h"

namespace {

constexpr int kChannels = 16;
constexpr int kSlots = 32;
constexpr int kMultW = 5;
constexpr uint64_t kMaxCycles = 3000000;
// The result of a trigger sampled at edge T is set at edge T + W + 1, so the
// port shows it from the edge after that
constexpr int kResultLag = 2;

struct Trigger {
  int slot = 0;
  int channel = 0;
  int64_t edge = 0;  // edge at which the slot trigger is sampled
  bool paddle = false;
  bool led = false;
  int window = 0;
  int expected_mult = -1;
  bool expected_veto = false;
};

// Reference: every trigger's multiplicity and veto from the triggers around it
class Reference {
 public:
  void reset() {
    triggers_.clear();
    window_ = 0;
  }

  void set_window(int window) { window_ = window; }
  int window() const { return window_; }

  Trigger& add(int slot, int channel, int64_t edge, bool paddle, bool led) {
    Trigger trigger;
    trigger.slot = slot;
    trigger.channel = channel;
    trigger.edge = edge;
    trigger.paddle = paddle;
    trigger.led = led;
    trigger.window = window_;
    triggers_.push_back(trigger);
    return triggers_.back();
  }

  // Result of a trigger once every trigger of its window is known. LED
  // triggers count for nobody, themselves included.
  void resolve(Trigger& trigger) const {
    uint32_t cells = 0;
    bool veto = false;
    for (const Trigger& other : triggers_) {
      const int64_t distance =
          other.edge > trigger.edge ? other.edge - trigger.edge : trigger.edge - other.edge;
      if (distance > trigger.window || other.led) continue;
      if (other.paddle) {
        veto = true;
      } else {
        cells |= 1u << other.channel;
      }
    }
    trigger.expected_mult = __builtin_popcount(cells);
    trigger.expected_veto = veto;
  }

  void forget_before(int64_t edge) {
    while (!triggers_.empty() && triggers_.front().edge < edge) triggers_.pop_front();
  }

 private:
  std::deque<Trigger> triggers_;
  int window_ = 0;
};

struct SlotState {
  bool held = false;
  Trigger trigger;
  bool resolved = false;
  int release_in = -1;  // cycles until release once the result is seen
};

struct Request {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
};

class CoincBench {
 public:
  explicit CoincBench(int argc, char** argv)
      : bench_(argc, argv, "kp_coinc", kMaxCycles), dut_(*bench_.dut) {}

  int run() {
    return kp::run_tests(
        bench_,
        {
            {"random", [this] { test_random(); }},
            {"window_edges", [this] { test_window_edges(); }},
            {"all_channels", [this] { test_all_channels(); }},
            {"paddle", [this] { test_paddle(); }},
            {"window_limits", [this] { test_window_limits(); }},
            {"reset", [this] { test_reset(); }},
            {"led", [this] { test_led(); }},
        },
        [this] { return ", " + std::to_string(results_checked_) + " results checked"; });
  }

 private:
  kp::Bench<Vdut> bench_;
  Vdut& dut_;
  Reference reference_;
  SlotState slots_[kSlots];
  int64_t edge_ = 0;
  bool in_reset_ = true;
  int reset_edges_ = 0;
  unsigned trigger_percent_ = 0;
  unsigned paddle_percent_ = 0;
  unsigned led_percent_ = 0;
  uint32_t forced_led_ = 0;
  uint32_t paddle_ = 0;
  uint32_t forced_channels_ = 0;
  std::deque<Request> requests_;
  bool busy_ = false;
  Request current_;
  int64_t pending_window_edge_ = -1;
  int pending_window_ = 0;
  uint64_t results_checked_ = 0;
  std::map<std::pair<int, bool>, uint64_t> outcomes_;  // (mult, veto) seen

  // Results of the last directed triggers, by channel
  std::vector<Trigger> finished_;

  // ------------------------------------------------------------ cycle

  void drive() {
    // Paddle flags change now and then, as commits would change them
    if (bench_.chance(paddle_percent_)) paddle_ ^= 1u << bench_.below(kChannels);
    dut_.ch_paddle = paddle_;

    uint32_t triggers = 0;
    uint32_t leds = 0;
    uint32_t releases = 0;
    for (int ch = 0; ch < kChannels; ++ch) {
      const bool fire = ((forced_channels_ >> ch) & 1u) || bench_.chance(trigger_percent_);
      if (!fire || in_reset_) continue;
      const bool led = ((forced_led_ >> ch) & 1u) || bench_.chance(led_percent_);
      for (int half = 0; half < 2; ++half) {
        const int slot = 2 * ch + half;
        if (!slots_[slot].held) {
          triggers |= 1u << slot;
          if (led) leds |= 1u << slot;
          break;
        }
      }
    }
    for (int slot = 0; slot < kSlots; ++slot) {
      if (slots_[slot].release_in == 0 && !in_reset_) releases |= 1u << slot;
    }
    dut_.slot_trigger = triggers;
    dut_.slot_led = leds;
    dut_.slot_release = releases;

    if (!busy_ && !requests_.empty() && !in_reset_) {
      current_ = requests_.front();
      requests_.pop_front();
      busy_ = true;
    }
    dut_.s_reg_valid = busy_;
    dut_.s_reg_write = busy_ ? current_.write : bench_.below(2);
    dut_.s_reg_addr = busy_ ? current_.addr : static_cast<uint32_t>(bench_.random()) & 0xFFFFCu;
    dut_.s_reg_wdata = busy_ ? current_.wdata : static_cast<uint32_t>(bench_.random());
  }

  void check_outputs() {
    for (int slot = 0; slot < kSlots; ++slot) {
      SlotState& state = slots_[slot];
      const bool valid = (dut_.coinc_valid >> slot) & 1u;
      const bool due =
          state.held && edge_ >= state.trigger.edge + state.trigger.window + kResultLag;
      bench_.check(valid == due, "slot %d valid %d, expected %d at edge %" PRId64, slot, valid, due,
                   edge_);
      if (!valid || !due) continue;
      if (!state.resolved) {
        reference_.resolve(state.trigger);
        state.resolved = true;
        state.release_in = static_cast<int>(bench_.below(bench_.chance(20) ? 40 : 3));
        finished_.push_back(state.trigger);
      }
      const kp::Bits mults = kp::get(dut_.coinc_mult, kSlots * kMultW);
      int mult = 0;
      for (int bit = 0; bit < kMultW; ++bit) {
        const int position = slot * kMultW + bit;
        mult |= static_cast<int>((mults[position / 32] >> (position % 32)) & 1u) << bit;
      }
      const bool veto = (dut_.coinc_veto >> slot) & 1u;
      bench_.check(mult == state.trigger.expected_mult && veto == state.trigger.expected_veto,
                   "slot %d trigger at edge %" PRId64 " W %d: MULT %d VETO %d, expected %d %d",
                   slot, state.trigger.edge, state.trigger.window, mult, veto,
                   state.trigger.expected_mult, state.trigger.expected_veto);
      ++results_checked_;
      ++outcomes_[{mult, veto}];
    }
  }

  // Bookkeeping of what the coming edge samples
  void after_edge() {
    for (int slot = 0; slot < kSlots; ++slot) {
      SlotState& state = slots_[slot];
      if ((dut_.slot_release >> slot) & 1u) {
        state = SlotState();
        continue;
      }
      if (state.resolved && state.release_in > 0) --state.release_in;
    }
    for (int slot = 0; slot < kSlots; ++slot) {
      if (!((dut_.slot_trigger >> slot) & 1u)) continue;
      const int channel = slot / 2;
      SlotState& state = slots_[slot];
      state = SlotState();
      state.held = true;
      state.trigger = reference_.add(slot, channel, edge_, (paddle_ >> channel) & 1u,
                                     (dut_.slot_led >> slot) & 1u);
    }
  }

  void complete_port() {
    if (!busy_ || !dut_.s_reg_ready) return;
    const bool refused = (current_.addr & 0xF00u) != 0;
    bench_.check(dut_.s_reg_error == refused, "error %d at %05x", dut_.s_reg_error, current_.addr);
    if (!current_.write && !refused) {
      const uint32_t expected =
          current_.addr == KP_COINC_WINDOW ? static_cast<uint32_t>(reference_.window()) : 0u;
      bench_.check(dut_.s_reg_rdata == expected, "read of %05x gave %08x, expected %08x",
                   current_.addr, dut_.s_reg_rdata, expected);
    }
    // A window written at edge w applies to triggers sampled at w and later
    if (current_.write && !refused && current_.addr == KP_COINC_WINDOW) {
      reference_.set_window(static_cast<int>(current_.wdata & 0xFFu));
    }
    busy_ = false;
  }

  void cycle() {
    drive();
    bench_.settle();
    if (in_reset_) {
      bench_.check(reset_edges_ == 0 || (!dut_.s_reg_ready && dut_.coinc_valid == 0),
                   "output active in reset");
      ++reset_edges_;
      bench_.tick();
      return;
    }
    check_outputs();
    complete_port();
    after_edge();
    reference_.forget_before(edge_ - 1000);
    ++edge_;
    bench_.tick();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) cycle();
  }

  void reset(int cycles) {
    dut_.rst_n = 0;
    in_reset_ = true;
    reset_edges_ = 0;
    busy_ = false;
    requests_.clear();
    for (int i = 0; i < cycles; ++i) cycle();
    dut_.rst_n = 1;
    in_reset_ = false;
    reference_.reset();
    for (SlotState& state : slots_) state = SlotState();
    edge_ = 0;
  }

  void access(bool write, uint32_t addr, uint32_t wdata = 0) {
    requests_.push_back({write, addr, wdata});
    for (int i = 0; i < 16 && (busy_ || !requests_.empty()); ++i) cycle();
    if (busy_ || !requests_.empty()) bench_.fatal("no answer at %05x", addr);
  }

  void set_window(int window) { access(true, KP_COINC_WINDOW, static_cast<uint32_t>(window)); }

  // Wait until every held slot has its result and has been released
  void drain() {
    for (int i = 0; i < 2000; ++i) {
      bool any = false;
      for (const SlotState& state : slots_) any = any || state.held;
      if (!any) return;
      cycle();
    }
    bench_.fatal("slots never released");
  }

  // Channels firing together at the coming edge, some of them LED
  void fire(uint32_t channels, uint32_t leds = 0) {
    forced_channels_ = channels;
    forced_led_ = leds;
    cycle();
    forced_channels_ = 0;
    forced_led_ = 0;
  }

  const Trigger* finished_of(int channel, int64_t edge) const {
    for (const Trigger& trigger : finished_) {
      if (trigger.channel == channel && trigger.edge == edge) return &trigger;
    }
    return nullptr;
  }

  // ------------------------------------------------------------ tests

  void test_random() {
    reset(4);
    paddle_percent_ = 1;
    led_percent_ = 10;
    for (int round = 0; round < 40; ++round) {
      set_window(bench_.chance(20) ? 255 : static_cast<int>(bench_.below(64)));
      trigger_percent_ = 1 + static_cast<unsigned>(bench_.below(8));
      for (int i = 0; i < 3000; ++i) {
        if (bench_.chance(1)) {
          requests_.push_back(
              {bench_.chance(50), KP_COINC_WINDOW, static_cast<uint32_t>(bench_.below(300))});
        }
        if (bench_.chance(1)) {
          requests_.push_back({bench_.chance(50),
                               KP_COINC_BASE + 4 * static_cast<uint32_t>(bench_.below(0x400)),
                               static_cast<uint32_t>(bench_.random())});
        }
        cycle();
      }
    }
    trigger_percent_ = 0;
    led_percent_ = 0;
    drain();
    bench_.check(outcomes_.size() > 20, "only %zu distinct results", outcomes_.size());
  }

  // A second channel at W and W + 1 cycles before and after the first
  void test_window_edges() {
    reset(2);
    const int windows[] = {0, 1, 2, 17, 128, 254, 255};
    for (int window : windows) {
      set_window(window);
      for (int offset : {-(window + 1), -window, window, window + 1}) {
        finished_.clear();
        const int64_t first = edge_ + 600;
        const int64_t second = first + offset;
        while (edge_ < std::max(first, second) + 1) {
          uint32_t channels = 0;
          if (edge_ == first) channels |= 1u << 3;
          if (edge_ == second) channels |= 1u << 9;
          fire(channels);
        }
        drain();
        const Trigger* a = finished_of(3, first);
        const Trigger* b = finished_of(9, second);
        if (!a || !b) bench_.fatal("W %d offset %d: triggers not placed", window, offset);
        const bool inside = std::abs(offset) <= window;
        bench_.check(std::abs(b->edge - a->edge) == std::abs(offset), "corner not reached");
        bench_.check(a->expected_mult == (inside ? 2 : 1) && b->expected_mult == (inside ? 2 : 1),
                     "W %d offset %d: reference MULT %d %d", window, offset, a->expected_mult,
                     b->expected_mult);
      }
    }
  }

  // Sixteen channels in one cycle, then with some of them paddles
  void test_all_channels() {
    reset(2);
    for (int round = 0; round < 20; ++round) {
      set_window(static_cast<int>(bench_.below(4)));
      paddle_ = round < 4 ? 0u : static_cast<uint32_t>(bench_.random()) & 0xFFFFu;
      finished_.clear();
      const int64_t edge = edge_;
      fire(0xFFFFu);
      drain();
      const int cells = __builtin_popcount(~paddle_ & 0xFFFFu);
      for (int ch = 0; ch < kChannels; ++ch) {
        const Trigger* trigger = finished_of(ch, edge);
        if (!trigger) bench_.fatal("channel %d did not trigger", ch);
        bench_.check(trigger->expected_mult == cells && trigger->expected_veto == (paddle_ != 0),
                     "round %d channel %d: reference MULT %d VETO %d", round, ch,
                     trigger->expected_mult, trigger->expected_veto);
      }
      // Both slots of every channel, in consecutive cycles
      fire(0xFFFFu);
      fire(0xFFFFu);
      drain();
    }
    paddle_ = 0;
  }

  // Paddle triggers at W and W + 1 from a cell, and paddles alone
  void test_paddle() {
    reset(2);
    paddle_ = 1u << 15;
    const int windows[] = {0, 3, 40, 255};
    for (int window : windows) {
      set_window(window);
      for (int offset : {-(window + 1), -window, 0, window, window + 1}) {
        finished_.clear();
        const int64_t cell = edge_ + 600;
        const int64_t paddle = cell + offset;
        while (edge_ < std::max(cell, paddle) + 1) {
          uint32_t channels = 0;
          if (edge_ == cell) channels |= 1u << 2;
          if (edge_ == paddle) channels |= 1u << 15;
          fire(channels);
        }
        drain();
        const Trigger* a = finished_of(2, cell);
        const Trigger* b = finished_of(15, paddle);
        if (!a || !b) bench_.fatal("W %d offset %d: triggers not placed", window, offset);
        const bool inside = std::abs(offset) <= window;
        bench_.check(a->expected_veto == inside && a->expected_mult == 1, "cell reference");
        bench_.check(b->expected_veto && b->expected_mult == (inside ? 1 : 0),
                     "W %d offset %d: paddle reference MULT %d VETO %d", window, offset,
                     b->expected_mult, b->expected_veto);
      }
    }
    // Paddle flag changed between two triggers of one channel
    set_window(50);
    paddle_ = 0;
    fire(1u << 4);
    idle(10);
    paddle_ = 1u << 4;
    fire(1u << 4);
    idle(5);
    fire(1u << 6);
    drain();
    paddle_ = 0;
  }

  // Window 0 and 255 under random traffic, and window changes in flight
  void test_window_limits() {
    reset(2);
    paddle_percent_ = 2;
    for (int window : {0, 255, 0, 255}) {
      set_window(window);
      trigger_percent_ = window == 0 ? 20 : 2;
      idle(20000);
    }
    trigger_percent_ = 3;
    for (int i = 0; i < 200; ++i) {
      set_window(static_cast<int>(bench_.below(256)));
      idle(static_cast<int>(bench_.below(30)));
    }
    trigger_percent_ = 0;
    drain();
  }

  // LED triggers among others: they open their own windows but raise no
  // slot's MULT or VETO, their own included
  void test_led() {
    reset(2);
    set_window(10);

    // Every channel LED at once, two paddles among them
    paddle_ = (1u << 0) | (1u << 15);
    finished_.clear();
    int64_t edge = edge_;
    fire(0xFFFFu, 0xFFFFu);
    drain();
    for (int ch = 0; ch < kChannels; ++ch) {
      const Trigger* trigger = finished_of(ch, edge);
      if (!trigger) bench_.fatal("channel %d did not trigger", ch);
      bench_.check(trigger->expected_mult == 0 && !trigger->expected_veto,
                   "lone LED fire, channel %d: reference MULT %d VETO %d", ch,
                   trigger->expected_mult, trigger->expected_veto);
    }

    // An LED fire with a cell and a paddle of physics inside the window, and
    // a physics trigger on an LED channel's other slot
    finished_.clear();
    edge = edge_;
    fire(0x7FFEu, 0x7FFEu);
    idle(2);
    fire(1u << 0);
    idle(3);
    fire((1u << 15) | (1u << 4));
    idle(1);
    drain();
    const Trigger* led = finished_of(7, edge);
    const Trigger* led_own = finished_of(4, edge);
    const Trigger* cell = finished_of(4, edge + 7);
    const Trigger* paddle = finished_of(0, edge + 3);
    if (!led || !led_own || !cell || !paddle) bench_.fatal("LED case: triggers not placed");
    bench_.check(led->expected_mult == 1 && led->expected_veto,
                 "LED trigger: reference MULT %d VETO %d", led->expected_mult, led->expected_veto);
    bench_.check(led_own->expected_mult == 1 && led_own->expected_veto,
                 "LED trigger with its own channel later: reference MULT %d VETO %d",
                 led_own->expected_mult, led_own->expected_veto);
    bench_.check(cell->expected_mult == 1 && cell->expected_veto,
                 "physics cell: reference MULT %d VETO %d", cell->expected_mult,
                 cell->expected_veto);
    bench_.check(paddle->expected_mult == 1 && paddle->expected_veto,
                 "physics paddle: reference MULT %d VETO %d", paddle->expected_mult,
                 paddle->expected_veto);
    paddle_ = 0;

    // Random traffic with LED triggers and window changes
    paddle_percent_ = 1;
    led_percent_ = 30;
    for (int round = 0; round < 20; ++round) {
      set_window(static_cast<int>(bench_.below(40)));
      trigger_percent_ = 2 + static_cast<unsigned>(bench_.below(6));
      idle(3000);
    }
    trigger_percent_ = 0;
    led_percent_ = 0;
    drain();
  }

  void test_reset() {
    for (int round = 0; round < 30; ++round) {
      reset(1 + static_cast<int>(bench_.below(4)));
      // Access in the first cycle after reset
      requests_.push_back({false, KP_COINC_WINDOW, 0});
      cycle();
      bench_.check(busy_, "access not started at the first edge");
      cycle();
      bench_.check(!busy_, "first access not answered");
      set_window(static_cast<int>(bench_.below(256)));
      trigger_percent_ = 5;
      paddle_percent_ = 2;
      idle(static_cast<int>(bench_.below(600)));
      // Reset with windows open and a transfer under way
      requests_.push_back({true, KP_COINC_WINDOW, 7});
      cycle();
    }
    trigger_percent_ = 0;
    reset(2);
    drain();
  }
};

}  // namespace

int main(int argc, char** argv) {
  CoincBench bench(argc, argv);
  return bench.run();
}
