// Unit testbench of kp_led: sixteen blocks in one fire and the update queue
#include <algorithm>
#include <random>
#include <string>
#include <vector>

#include "led_bench.h"

namespace {

using led::kChannels;
using led::kService;
using led::kUpdateLag;
using led::kUpdateSpacing;
using led::TapEvent;

constexpr uint64_t kMaxCycles = 400000;
constexpr uint32_t kDelay = 20;
constexpr uint32_t kWindow = 16;

// Operands of one channel's update as the test plans them
struct Plan {
  uint32_t total = 0;
  uint32_t ref = 0;
  uint32_t gain = 0;
  uint32_t smooth = 0;
  uint32_t gain_min = 0;
  uint32_t gain_max = 0xFFFF;
  led::Update result;
};

class QueueBench {
 public:
  QueueBench(int argc, char** argv) : led_(argc, argv, "kp_led", kMaxCycles), bench_(led_.bench()) {}

  int run() {
    return kp::run_tests(
        bench_,
        {
            {"queue", [this] { test_queue(); }},
            {"track_clear", [this] { test_track_clear(); }},
        },
        [this] {
          return ", " + std::to_string(led_.accesses_checked()) + " accesses and " +
                 std::to_string(updates_checked_) + " updates checked";
        });
  }

 private:
  led::LedBench led_;
  kp::Bench<Vdut>& bench_;
  uint64_t updates_checked_ = 0;

  // ------------------------------------------------------------ helpers

  void setup(uint32_t smooth, uint32_t gain_min, uint32_t gain_max) {
    led_.reset(3);
    led_.write(KP_LED_MASK, 0xFFFF);
    led_.write(KP_LED_DELAY, kDelay);
    led_.write(KP_LED_WINDOW, kWindow);
    led_.write(KP_LED_SMOOTH, smooth);
    led_.write(KP_LED_GAIN_MIN, gain_min);
    led_.write(KP_LED_GAIN_MAX, gain_max);
  }

  uint32_t random_gain() { return 0x1000 + static_cast<uint32_t>(bench_.below(0xB000)); }

  // A reference level whose update moves the gain under both settings
  uint32_t moving_ref(uint32_t total, uint32_t gain, const Plan& first, const Plan& second) {
    for (;;) {
      const uint32_t target = 0x3000 + static_cast<uint32_t>(bench_.below(0x8000));
      const uint32_t ref = static_cast<uint32_t>((uint64_t{target} * total) >> 14) + 1;
      const led::Update a =
          led::update_gain(total, ref, gain, first.smooth, first.gain_min, first.gain_max);
      const led::Update b =
          led::update_gain(total, ref, gain, second.smooth, second.gain_min, second.gain_max);
      if (a.gain != gain && b.gain != gain) return ref;
    }
  }

  // A fire by command, one LED trigger per masked channel and the good
  // events at the tap in a random order; returns the fire edge
  int64_t fire_with_events(uint32_t channels, const uint32_t* totals, int64_t tap_from) {
    const led::Answer answer = led_.access(true, KP_LED_FIRE, KP_LED_FIRE_GO);
    bench_.check(!answer.error, "FIRE refused");
    const int64_t fire = led_.last_completion();
    std::vector<int> order;
    for (int c = 0; c < kChannels; ++c) {
      if (!((channels >> c) & 1u)) continue;
      const int64_t t = fire + kDelay + static_cast<int64_t>(bench_.below(kWindow));
      led_.trigger(c, t, static_cast<int>(bench_.below(2)));
      led_.inside(c, t - 2, t + 90);
      order.push_back(c);
    }
    std::shuffle(order.begin(), order.end(), std::mt19937(static_cast<unsigned>(bench_.random())));
    int64_t at = fire + tap_from;
    for (int c : order) {
      TapEvent event;
      event.channel = c;
      event.total = static_cast<int32_t>(totals[c]);
      at = led_.admit(at, event) + 1 + static_cast<int64_t>(bench_.below(4));
    }
    return fire;
  }

  uint32_t expected_status(int64_t w, int64_t first_start, int first, int last) {
    uint32_t pending = 0;
    bool busy = false;
    for (int c = first; c <= last; ++c) {
      const int64_t start = first_start + kUpdateSpacing * (c - first);
      if (start > w - 1) pending |= 1u << c;
      if (w >= start + 1 && w <= start + kUpdateLag) busy = true;
    }
    return pending | (busy ? KP_LED_STATUS_BUSY : 0u);
  }

  void check_status_at(int64_t w, uint32_t expected) {
    const uint32_t seen = led_.access_at(w, false, KP_LED_STATUS).rdata;
    bench_.check(seen == expected, "LED_STATUS %08x at edge %" PRId64 ", expected %08x", seen, w,
                 expected);
  }

  // The port's gain of channel c changes at edge at to value, and at no other edge
  void check_written(int c, int64_t at, uint32_t value, int64_t from, int64_t to) {
    int writes = 0;
    bool found = false;
    for (const led::GainChange& change : led_.gain_changes()) {
      if (change.channel != c || change.edge < from || change.edge > to) continue;
      ++writes;
      found = found || (change.edge == at && change.value == value);
    }
    bench_.check(found && writes == 1,
                 "channel %d: %d gain changes, expected one to %04x at edge %" PRId64, c, writes,
                 value, at);
    ++updates_checked_;
  }

  void check_unchanged(int c, int64_t from, int64_t to) {
    for (const led::GainChange& change : led_.gain_changes()) {
      bench_.check(change.channel != c || change.edge < from || change.edge > to,
                   "channel %d: gain written to %04x at edge %" PRId64, c, change.value,
                   change.edge);
    }
  }

  // ------------------------------------------------------------ tests

  // Sixteen blocks end in one fire; the queue serves them lowest first, 97
  // edges apart, with operands taken at each start
  void test_queue() {
    setup(2, 0x2000, 0xC000);
    Plan plans[kChannels];
    Plan early;
    early.smooth = 2;
    early.gain_min = 0x2000;
    early.gain_max = 0xC000;
    Plan late;
    late.smooth = 5;
    late.gain_min = 0x3000;
    late.gain_max = 0xB000;
    uint32_t totals[kChannels];
    for (int c = 0; c < kChannels; ++c) {
      Plan& plan = plans[c];
      plan = c <= 5 ? early : late;
      plan.total = 1000 + static_cast<uint32_t>(bench_.below(200000));
      plan.gain = random_gain();
      plan.ref = moving_ref(plan.total, plan.gain, early, late);
      totals[c] = plan.total;
      led_.write(KP_LED_GAIN(c), plan.gain);
      led_.write(KP_LED_REF(c), plan.ref);
    }
    // Two channels with targets outside the bounds, for RANGE
    plans[2].ref = static_cast<uint32_t>((uint64_t{0x1000} * plans[2].total) >> 14);
    plans[12].ref = static_cast<uint32_t>((uint64_t{0xF000} * plans[12].total) >> 14);
    for (int c : {2, 12}) {
      plans[c].gain = 0x8000;
      led_.write(KP_LED_GAIN(c), plans[c].gain);
      led_.write(KP_LED_REF(c), plans[c].ref);
    }
    led_.write(KP_LED_CTRL, KP_LED_CTRL_TRACK);

    const int64_t fire = fire_with_events(0xFFFF, totals, 300);
    led_.run_until(fire + 3000);
    for (int c = 0; c < kChannels; ++c) {
      const uint32_t mean = led_.read(KP_LED_MEAN(c));
      bench_.check(mean == plans[c].total, "LED_MEAN %d is %u, expected %u", c, mean,
                   plans[c].total);
    }
    const int64_t first_start = fire + kService;
    auto start_of = [&](int c) { return first_start + kUpdateSpacing * c; };
    check_status_at(first_start, 0xFFFF);
    check_status_at(first_start + 2, expected_status(first_start + 2, first_start, 0, 15));

    // Refused GAIN write while TRACK is set
    const led::Answer refused = led_.access(true, KP_LED_GAIN(3), 0x1234);
    bench_.check(refused.error, "GAIN write accepted while TRACK is set");

    // Operands written during the update of channel 5
    const int64_t mid = start_of(5);
    led_.run_until(mid + 5);
    led_.write(KP_LED_SMOOTH, late.smooth);
    led_.write(KP_LED_GAIN_MIN, late.gain_min);
    led_.write(KP_LED_GAIN_MAX, late.gain_max);
    const uint32_t ref10 = moving_ref(plans[10].total, plans[10].gain, early, late);
    plans[10].ref = ref10;
    led_.write(KP_LED_REF(10), ref10);
    const uint32_t next_ref5 = plans[5].ref + 777;
    led_.write(KP_LED_REF(5), next_ref5);
    bench_.check(led_.edge() < mid + kUpdateLag, "writes ran past the update of channel 5");

    // LED_STATUS around each start and write
    for (int c = 6; c < kChannels; ++c) {
      const int64_t done = start_of(c) + kUpdateLag;
      const int64_t first_read = done + (c % 2);
      check_status_at(first_read, expected_status(first_read, first_start, 0, 15));
      check_status_at(first_read + 2, expected_status(first_read + 2, first_start, 0, 15));
    }
    led_.run_until(start_of(15) + 200);

    uint32_t range = 0;
    for (int c = 0; c < kChannels; ++c) {
      Plan& plan = plans[c];
      plan.result = led::update_gain(plan.total, plan.ref, plan.gain, plan.smooth, plan.gain_min,
                                     plan.gain_max);
      if (plan.result.range) range |= 1u << c;
      check_written(c, start_of(c) + kUpdateLag, plan.result.gain, fire, led_.edge());
    }
    bench_.check(range == ((1u << 2) | (1u << 12)), "planned RANGE %04x", range);
    const uint32_t alarms = led_.read(KP_LED_ALARM_RANGE);
    bench_.check(alarms == range, "LED_ALARM_RANGE %04x, expected %04x", alarms, range);
    bench_.check(led_.read(KP_LED_STATUS) == 0, "queue not empty");

    // A second fire: LED_REF of channel 5 written during its update applies now
    led_.write(KP_LED_ALARM_RANGE, range);
    led_.forget_observations();
    uint32_t second_totals[kChannels];
    for (int c = 0; c < kChannels; ++c) second_totals[c] = plans[c].total;
    led_.run_until(fire + led::kMinGap);
    const int64_t second = fire_with_events(1u << 5, second_totals, 500);
    const led::Update expected =
        led::update_gain(plans[5].total, next_ref5, plans[5].result.gain, late.smooth,
                         late.gain_min, late.gain_max);
    led_.run_until(second + kService + kUpdateLag + 50);
    check_written(5, second + kService + kUpdateLag, expected.gain, second, led_.edge());
  }

  // TRACK cleared in the middle of an update, in the done cycle and at a
  // start edge: nothing more is written and the host owns GAIN from the
  // next edge
  void test_track_clear() {
    setup(1, 0, 0xFFFF);
    uint32_t totals[kChannels];
    uint32_t targets[kChannels];
    for (int c = 0; c < kChannels; ++c) {
      totals[c] = 5000 + static_cast<uint32_t>(bench_.below(50000));
      targets[c] = 0x3000 + static_cast<uint32_t>(bench_.below(0x8000));
      const uint32_t ref = static_cast<uint32_t>((uint64_t{targets[c]} * totals[c]) >> 14);
      targets[c] = led::target_gain(totals[c], ref);
      led_.write(KP_LED_GAIN(c), random_gain());
      led_.write(KP_LED_REF(c), ref);
    }

    struct Round {
      int channel;
      int64_t offset;  // from the channel's start
    };
    const Round rounds[] = {{7, 50}, {3, kUpdateLag}, {9, 0}, {0, 1}, {15, kUpdateLag - 1}};
    int64_t next_fire = led_.edge() + 10;
    for (const Round& round : rounds) {
      // A gain far from the target, so that the cancelled update would show
      led_.write(KP_LED_GAIN(round.channel), targets[round.channel] + 0x1000);
      led_.write(KP_LED_CTRL, KP_LED_CTRL_TRACK);
      led_.forget_observations();
      led_.run_until(next_fire);
      const int64_t fire = fire_with_events(0xFFFF, totals, 300);
      const int64_t start = fire + kService + kUpdateSpacing * round.channel;
      const int64_t clear_at = start + round.offset;
      led_.access_at(clear_at, true, KP_LED_CTRL, 0);

      // The host's GAIN write right after, accepted and kept
      uint32_t host_gain = random_gain();
      if (host_gain == targets[round.channel] + 0x1000) ++host_gain;
      const led::Answer answer = led_.access(true, KP_LED_GAIN(round.channel), host_gain);
      bench_.check(!answer.error, "round %d: GAIN write after TRACK clear refused",
                   round.channel);
      const int64_t host_edge = led_.last_completion();
      bench_.check(led_.read(KP_LED_STATUS) == 0, "round %d: queue not empty", round.channel);
      led_.run_until(fire + kService + kUpdateSpacing * kChannels + 300);

      for (int c = 0; c < kChannels; ++c) {
        const int64_t c_start = fire + kService + kUpdateSpacing * c;
        if (c < round.channel) {
          bench_.check(led_.read(KP_LED_GAIN(c)) == led_.model().channel(c).gain,
                       "gain %d after the round", c);
          continue;
        }
        if (c == round.channel) {
          check_written(c, host_edge, host_gain, clear_at, led_.edge());
          check_unchanged(c, c_start, clear_at - 1);
        } else {
          check_unchanged(c, clear_at, led_.edge());
        }
      }
      bench_.check(led_.read(KP_LED_GAIN(round.channel)) == host_gain,
                   "round %d: host gain not kept", round.channel);
      next_fire = fire + led::kMinGap;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  QueueBench bench(argc, argv);
  return bench.run();
}
