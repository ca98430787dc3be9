// Unit testbench of kp_led: reset in mid-fire, mid-window and mid-update
#include <string>

#include "led_bench.h"

namespace {

using led::kChannels;
using led::kService;
using led::kUpdateLag;
using led::kUpdateSpacing;

constexpr uint64_t kMaxCycles = 2000000;
constexpr int kRounds = 40;

enum Point { kFireHigh, kWindow, kUpdate, kAccess, kAnywhere, kPoints };

class ResetBench {
 public:
  ResetBench(int argc, char** argv)
      : led_(argc, argv, "kp_led", kMaxCycles), bench_(led_.bench()) {}

  int run() {
    return kp::run_tests(bench_, {{"reset", [this] { test_reset(); }}}, [this] {
      return ", " + std::to_string(led_.accesses_checked()) + " accesses, " +
             std::to_string(resets_) + " resets";
    });
  }

 private:
  led::LedBench led_;
  kp::Bench<Vdut>& bench_;
  int resets_ = 0;

  // Settings, gains and a fire whose LED events end blocks on every channel
  int64_t busy_fire(uint32_t delay, uint32_t window) {
    led_.write(KP_LED_WIDTH, 255);
    led_.write(KP_LED_DELAY, delay);
    led_.write(KP_LED_WINDOW, window);
    led_.write(KP_LED_MASK, 0xFFFF);
    led_.write(KP_LED_MISS_LIMIT, 1);
    for (int c = 0; c < kChannels; ++c) {
      led_.write(KP_LED_GAIN(c), 0x2000 + static_cast<uint32_t>(bench_.below(0x4000)));
      led_.write(KP_LED_REF(c), 5000 + static_cast<uint32_t>(bench_.below(5000)));
    }
    led_.write(KP_LED_CTRL, KP_LED_CTRL_ENABLE | KP_LED_CTRL_TRACK | KP_LED_CTRL_SCALE);
    const led::Answer answer = led_.access(true, KP_LED_FIRE, KP_LED_FIRE_GO);
    bench_.check(!answer.error, "FIRE refused");
    const int64_t fire = led_.last_completion();
    for (int c = 0; c < kChannels; ++c) {
      if (c % 5 == 4) continue;  // a MISS on these, with its alarm
      const int64_t t = fire + delay + static_cast<int64_t>(bench_.below(window));
      led_.trigger(c, t, static_cast<int>(bench_.below(2)));
      led_.inside(c, t - 1, t + 20);
      led::TapEvent event;
      event.channel = c;
      event.total = 1000 + static_cast<int32_t>(bench_.below(20000));
      led_.admit(fire + delay + window + 200 + 3 * c, event);
    }
    return fire;
  }

  void check_reset_state(int round) {
    const uint32_t status = led_.read(KP_LED_STATUS);
    const uint32_t fires = led_.read(KP_LED_FIRES);
    const uint32_t ctrl = led_.read(KP_LED_CTRL);
    const uint32_t alarms = led_.read(KP_LED_ALARM_MISS) | led_.read(KP_LED_ALARM_RANGE);
    bool gains = true;
    for (int c = 0; c < kChannels; ++c) gains = gains && led_.gain_port(c) == led::kGainOne;
    bench_.check(status == 0 && ctrl == 0 && alarms == 0 && gains && !led_.irq(),
                 "round %d after reset: LED_STATUS %08x LED_CTRL %u alarms %04x gains %s", round,
                 status, ctrl, alarms, gains ? "1.0" : "not 1.0");
    bench_.check(fires <= 1, "round %d: LED_FIRES %u after reset", round, fires);
    led_.read_page();
  }

  void test_reset() {
    led_.reset(3);
    for (int round = 0; round < kRounds; ++round) {
      const Point point = static_cast<Point>(round % kPoints);
      const uint32_t delay = static_cast<uint32_t>(bench_.below(200));
      const uint32_t window = 1 + static_cast<uint32_t>(bench_.below(255));
      led_.write(KP_LED_AVG, 0);
      const int64_t fire = busy_fire(delay, window);

      int64_t reset_at = fire;
      switch (point) {
        case kFireHigh:
          reset_at = fire + 1 + static_cast<int64_t>(bench_.below(250));
          break;
        case kWindow:
          reset_at = fire + delay + led::kTriggerLag + static_cast<int64_t>(bench_.below(window));
          break;
        case kUpdate:
          reset_at = fire + kService + kUpdateSpacing * static_cast<int64_t>(bench_.below(12)) +
                     1 + static_cast<int64_t>(bench_.below(kUpdateLag));
          break;
        case kAccess:
        case kAnywhere:
          reset_at = fire + 1 + static_cast<int64_t>(bench_.below(6000));
          break;
        default:
          break;
      }
      reset_at = std::max(reset_at, led_.edge());
      led_.run_until(reset_at);
      if (point == kUpdate) {
        bench_.check(led_.model().engine_busy(), "round %d: no update in flight at the reset",
                     round);
      }
      if (point == kAccess) {
        led_.queue(true, KP_LED_GAIN(3), 0x1111);
        led_.cycle();
      }
      led_.reset(1 + static_cast<int>(bench_.below(4)));
      ++resets_;

      // An access in the first cycle after reset: FIRE, a write or a read
      const unsigned first = static_cast<unsigned>(bench_.below(3));
      if (first == 0) {
        const led::Answer answer = led_.access(true, KP_LED_FIRE, KP_LED_FIRE_GO);
        bench_.check(!answer.error, "round %d: FIRE refused in the first access after reset",
                     round);
        const int64_t f = led_.last_completion();
        led_.idle(4);
        bench_.check(!led_.fire_runs().empty() && led_.fire_runs()[0].first == f + 1,
                     "round %d: no fire after the first FIRE", round);
      } else if (first == 1) {
        led_.write(KP_LED_PERIOD, 9000 + static_cast<uint32_t>(bench_.below(100)));
      } else {
        const uint32_t addr = KP_LED_CTRL + 4 * static_cast<uint32_t>(bench_.below(20));
        led_.read(addr);
      }
      bench_.check(led_.last_completion() <= 8, "round %d: first access took until edge %" PRId64,
                   round, led_.last_completion());
      check_reset_state(round);

      // Nothing left of the fire, the window or the queue
      led_.run_until(led_.edge() + kService + kUpdateSpacing * kChannels + 100);
      bench_.check(led_.gain_changes().empty(), "round %d: a gain written after reset", round);
      const uint32_t miss = led_.read(KP_LED_ALARM_MISS);
      bench_.check(miss == 0, "round %d: MISS %04x from a window before reset", round, miss);
      for (int c = 0; c < kChannels; ++c) {
        bench_.check(led_.window_runs(c).empty(),
                     "round %d: channel %d window after reset", round, c);
      }
      led_.run_until(led_.edge() + led::kMinGap);
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  ResetBench bench(argc, argv);
  return bench.run();
}
