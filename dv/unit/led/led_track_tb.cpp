// Unit testbench of kp_led: LED events at the tap, blocks, misses and alarms
#include <string>
#include <vector>

#include "led_bench.h"

namespace {

using led::kChannels;
using led::kMinGap;
using led::kService;
using led::kUpdateLag;
using led::TapEvent;

constexpr uint64_t kMaxCycles = 12000000;
constexpr int64_t kDelay = 30;
constexpr int64_t kWindow = 20;
constexpr int64_t kDecide = kDelay + kWindow + led::kDecideLag;
constexpr int64_t kTapFrom = 150;

class TrackBench {
 public:
  TrackBench(int argc, char** argv)
      : led_(argc, argv, "kp_led", kMaxCycles), bench_(led_.bench()) {}

  int run() {
    return kp::run_tests(
        bench_,
        {
            {"verdicts", [this] { test_verdicts(); }},
            {"blocks", [this] { test_blocks(); }},
            {"block_1024", [this] { test_block_1024(); }},
            {"misses", [this] { test_misses(); }},
            {"random", [this] { test_random(); }},
            {"tap_timing", [this] { test_tap_timing(); }},
        },
        [this] {
          return ", " + std::to_string(led_.accesses_checked()) + " accesses and " +
                 std::to_string(fires_) + " fires";
        });
  }

 private:
  led::LedBench led_;
  kp::Bench<Vdut>& bench_;
  uint64_t fires_ = 0;

  // Counters the tests expect, kept by hand
  struct Expected {
    uint32_t outlier = 0;
    uint32_t block = 0;
    uint32_t run = 0;
    uint32_t miss = 0;
    uint32_t busy = 0;
  };
  Expected expected_[kChannels];

  // ------------------------------------------------------------ helpers

  void setup(uint32_t mask = 0xFFFF) {
    led_.reset(2);
    led_.write(KP_LED_DELAY, kDelay);
    led_.write(KP_LED_WINDOW, kWindow);
    led_.write(KP_LED_MASK, mask);
    for (Expected& expected : expected_) expected = Expected();
  }

  // A FIRE command at the first edge it is accepted from
  int64_t fire() {
    if (led_.model().has_fire()) led_.run_until(led_.model().last_fire() + kMinGap);
    const led::Answer answer = led_.access(true, KP_LED_FIRE, KP_LED_FIRE_GO);
    bench_.check(!answer.error, "FIRE refused at edge %" PRId64, led_.last_completion());
    ++fires_;
    return led_.last_completion();
  }

  // An LED trigger at window index, with the channel inside around it
  void led_trigger(int c, int64_t fire, int64_t index = -1, int half = 0) {
    if (index < 0) index = static_cast<int64_t>(bench_.below(kWindow));
    const int64_t t = fire + kDelay + index;
    led_.trigger(c, t, half);
    led_.inside(c, t - 2, t + 40);
  }

  int64_t tap(int c, int64_t at, int32_t total, uint32_t reasons = 0, bool recovered = false) {
    TapEvent event;
    event.channel = c;
    event.total = total;
    event.reasons = reasons;
    event.recovered = recovered;
    return led_.admit(at, event);
  }

  // A good LED event of channel c in a fire
  void good(int c, int64_t fire, int32_t total) {
    led_trigger(c, fire);
    tap(c, fire + kTapFrom + 2 * c, total);
  }

  void check_counters(const char* when) {
    for (int c = 0; c < kChannels; ++c) {
      const Expected& e = expected_[c];
      const uint32_t outlier = led_.read(KP_LED_OUTLIER(c));
      const uint32_t block = led_.read(KP_LED_BLOCK(c));
      const uint32_t run = led_.read(KP_LED_RUN(c));
      const uint32_t miss = led_.read(KP_LED_MISS(c));
      const uint32_t busy = led_.read(KP_LED_BUSY(c));
      bench_.check(outlier == e.outlier && block == e.block && run == e.run && miss == e.miss &&
                       busy == e.busy,
                   "%s, channel %d: OUTLIER %u BLOCK %u RUN %u MISS %u BUSY %u, expected %u %u "
                   "%u %u %u",
                   when, c, outlier, block, run, miss, busy, e.outlier, e.block, e.run, e.miss,
                   e.busy);
    }
  }

  void settle_fire(int64_t fire) { led_.run_until(fire + kService - 100); }

  uint32_t mean_of(const std::vector<int64_t>& totals) {
    int64_t sum = 0;
    for (int64_t total : totals) sum += total;
    return static_cast<uint32_t>(sum / static_cast<int64_t>(totals.size()));
  }

  // ------------------------------------------------------------ tests

  // Good, outlier and not good; the band's edges, signed; only the first
  // LED event of a fire counts
  void test_verdicts() {
    setup();
    led_.write(KP_LED_AVG, 10);
    led_.write(KP_LED_LOW, 1000);
    led_.write(KP_LED_HIGH, 2000);

    int64_t f = fire();
    const int32_t first_totals[] = {999, 1000, 2000, 2001};
    for (int c = 0; c < 4; ++c) {
      led_trigger(c, f);
      tap(c, f + kTapFrom + c, first_totals[c]);
    }
    expected_[0].outlier = expected_[3].outlier = 1;
    expected_[0].run = expected_[3].run = 1;
    expected_[1].block = expected_[2].block = 1;
    // Each reason bit 0 to 7 alone, then RECOVERED, in band
    for (int bit = 0; bit < 8; ++bit) {
      const int c = 4 + bit;
      led_trigger(c, f);
      tap(c, f + kTapFrom + c, 1500, 1u << bit);
      expected_[c].run = 1;
    }
    led_trigger(12, f);
    tap(12, f + kTapFrom + 12, 1500, 0, true);
    expected_[12].run = 1;
    // A good first event, then an outlier of the same fire
    led_trigger(13, f, 0);
    led_trigger(13, f, 5, 1);
    tap(13, f + kTapFrom + 13, 1500);
    tap(13, f + kTapFrom + 40, 5);
    expected_[13].block = 1;
    // A bad first event, then a good one
    led_trigger(14, f, 1);
    led_trigger(14, f, 9, 1);
    tap(14, f + kTapFrom + 14, 1500, 0x80);
    tap(14, f + kTapFrom + 41, 1500);
    expected_[14].run = 1;
    // No LED trigger, and an event at the tap that is not LED
    TapEvent other;
    other.channel = 15;
    other.led = false;
    other.total = 1500;
    led_.admit(f + kTapFrom + 15, other);
    expected_[15].miss = expected_[15].run = 1;
    settle_fire(f);
    check_counters("first fire");

    // Signed band: LOW at the most negative value
    led_.write(KP_LED_LOW, 0x80000000u);
    led_.write(KP_LED_HIGH, 100);
    f = fire();
    const int32_t second_totals[] = {100, 101, 1, 0x7FFFFFFF};
    for (int c = 0; c < 4; ++c) {
      led_trigger(c, f);
      tap(c, f + kTapFrom + c, second_totals[c]);
    }
    expected_[0].block += 1;
    expected_[0].run = 0;
    expected_[1].outlier += 1;
    expected_[1].run += 1;
    expected_[2].block += 1;
    expected_[3].outlier += 1;
    expected_[3].run += 1;
    // A reason bit on an event out of band is not an outlier
    led_trigger(4, f);
    tap(4, f + kTapFrom + 4, 5000, 0x01);
    expected_[4].run += 1;
    for (int c = 5; c < kChannels; ++c) {
      expected_[c].miss += 1;
      expected_[c].run += 1;
    }
    settle_fire(f);
    check_counters("second fire");

    // LOW of -1 and the largest HIGH
    led_.write(KP_LED_LOW, 0xFFFFFFFFu);
    led_.write(KP_LED_HIGH, 0x7FFFFFFF);
    f = fire();
    const int32_t third_totals[] = {1, 0x7FFFFFFF, 0x40000000, 77};
    for (int c = 0; c < 4; ++c) {
      led_trigger(c, f);
      tap(c, f + kTapFrom + c, third_totals[c]);
      expected_[c].block += 1;
      expected_[c].run = 0;
    }
    for (int c = 4; c < kChannels; ++c) {
      expected_[c].miss += 1;
      expected_[c].run += 1;
    }
    settle_fire(f);
    check_counters("third fire");
    led_.read_page();
  }

  // LED_MEAN of blocks of 4, 1, 8 and 2 events, LED_AVG changed mid-block
  void test_blocks() {
    setup(0x00FF);
    std::vector<int64_t> open[8];
    uint32_t means[8] = {};
    // One fire with a good event on channels 0 to 7, in a block of size events
    auto one_fire = [&](size_t size) {
      const int64_t f = fire();
      for (int c = 0; c < 8; ++c) {
        // Totals near the largest on the upper channels fill the sum's width
        const int32_t total = c < 4 ? 1 + static_cast<int32_t>(bench_.below(1000000))
                                    : 0x7FFFFFFF - static_cast<int32_t>(bench_.below(1000));
        good(c, f, total);
        open[c].push_back(total);
        if (open[c].size() == size) {
          means[c] = mean_of(open[c]);
          open[c].clear();
        }
      }
      settle_fire(f);
      for (int c = 0; c < 8; ++c) {
        const uint32_t mean = led_.read(KP_LED_MEAN(c));
        const uint32_t block = led_.read(KP_LED_BLOCK(c));
        bench_.check(mean == means[c] && block == open[c].size(),
                     "block of %zu, channel %d: LED_MEAN %u LED_BLOCK %u, expected %u %zu", size,
                     c, mean, block, means[c], open[c].size());
      }
    };

    led_.write(KP_LED_AVG, 2);
    one_fire(4);
    led_.write(KP_LED_AVG, 0);
    for (int k = 0; k < 3; ++k) one_fire(4);
    one_fire(1);
    led_.write(KP_LED_AVG, 3);
    one_fire(8);
    led_.write(KP_LED_AVG, 10);
    for (int k = 0; k < 7; ++k) one_fire(8);
    led_.write(KP_LED_AVG, 1);
    one_fire(2);
    one_fire(2);
    led_.read_page();
  }

  // A block of 1,024 events near the largest TOTAL
  void test_block_1024() {
    setup(0x0003);
    led_.write(KP_LED_AVG, 10);
    int64_t sums[2] = {0, 0};
    for (int k = 1; k <= 1024; ++k) {
      const int64_t f = fire();
      const int32_t totals[2] = {0x7FFFFFFF - static_cast<int32_t>(bench_.below(5)),
                                 1 + static_cast<int32_t>(bench_.below(0x7FFFFFFE))};
      for (int c = 0; c < 2; ++c) {
        good(c, f, totals[c]);
        sums[c] += totals[c];
      }
      if (k % 256 != 255 && k != 1024) continue;
      settle_fire(f);
      for (int c = 0; c < 2; ++c) {
        const uint32_t block = led_.read(KP_LED_BLOCK(c));
        const uint32_t mean = led_.read(KP_LED_MEAN(c));
        const uint32_t expected_mean = k == 1024 ? static_cast<uint32_t>(sums[c] >> 10) : 0;
        bench_.check(block == static_cast<uint32_t>(k % 1024) && mean == expected_mean,
                     "channel %d after %d events: LED_BLOCK %u LED_MEAN %u, expected %d %u", c, k,
                     block, mean, k % 1024, expected_mean);
      }
    }
  }

  // MISS and BUSY at the decision edge, runs, the MISS alarm, the sum it
  // discards and the update it prevents
  void test_misses() {
    setup(0xFBFF);
    led_.write(KP_LED_MISS_LIMIT, 3);
    led_.write(KP_LED_AVG, 2);

    // Channel 10 is outside the mask; 0 and 12 to 15 never see their LED. The
    // LED triggers of 6, 9 and 11 are never admitted, so they count nowhere.
    auto classify = [&](int64_t f) {
      led_.inside(1, f + kDelay, f + kDelay);
      led_.inside(2, f + kDelay + kWindow - 1, f + kDelay + kWindow - 1);
      led_.inside(3, f + kDelay - 1, f + kDelay - 1);
      led_.inside(4, f + kDelay + kWindow, f + kDelay + kWindow);
      led_.trigger(7, f + kDelay - 1);
      led_.trigger(8, f + kDelay + kWindow);
      led_.trigger(10, f + kDelay);
      led_.inside(10, f + kDelay, f + kDelay + 5);
      led_trigger(6, f, kWindow - 1);
      led_trigger(9, f, 3, 1);
      led_trigger(11, f, 0);
      for (int c : {1, 2}) expected_[c].busy += 1;
      for (int c : {0, 3, 4, 7, 8, 12, 13, 14, 15}) {
        expected_[c].miss += 1;
        expected_[c].run += 1;
      }
    };

    // Channel 5: good events in fires 1 and 2, then none until MISS
    int64_t f = fire();
    classify(f);
    led_trigger(5, f, 0);
    tap(5, f + kTapFrom + 5, 4000);
    expected_[5].block = 1;
    // The decision edge: LED_MISS before and after it
    const uint32_t before = led_.access_at(f + kDecide, false, KP_LED_MISS(0)).rdata;
    const uint32_t after = led_.access_at(f + kDecide + 2, false, KP_LED_MISS(0)).rdata;
    bench_.check(before == 0 && after == 1, "LED_MISS %u at the decision edge, %u two later",
                 before, after);
    settle_fire(f);
    check_counters("fire 1");

    f = fire();
    classify(f);
    led_trigger(5, f, kWindow - 1, 1);
    tap(5, f + kTapFrom + 5, 4001);
    expected_[5].block = 2;
    const uint32_t busy_before = led_.access_at(f + kDecide - 1, false, KP_LED_BUSY(2)).rdata;
    const uint32_t busy_after = led_.access_at(f + kDecide + 1, false, KP_LED_BUSY(2)).rdata;
    bench_.check(busy_before == 1 && busy_after == 2, "LED_BUSY %u before the decision, %u after",
                 busy_before, busy_after);
    settle_fire(f);
    check_counters("fire 2");

    // Fire 3: run 3 on the missing channels sets MISS at the decision edge
    f = fire();
    classify(f);
    expected_[5].miss += 1;
    expected_[5].run += 1;
    const uint32_t alarm_before = led_.access_at(f + kDecide, false, KP_LED_ALARM_MISS).rdata;
    bench_.check(led_.irq(), "irq_led low after the MISS edge");
    const uint32_t alarm_after = led_.access_at(f + kDecide + 2, false, KP_LED_ALARM_MISS).rdata;
    bench_.check(led_.irq(), "irq_led low with MISS set");
    const uint32_t missing = (1u << 0) | (1u << 3) | (1u << 4) | (1u << 7) | (1u << 8) | 0xF000u;
    bench_.check(alarm_before == 0 && alarm_after == missing,
                 "LED_ALARM_MISS %04x at the decision edge, %04x after, expected %04x",
                 alarm_before, alarm_after, missing);
    settle_fire(f);
    check_counters("fire 3");

    // Fires 4 and 5: channel 5 reaches MISS and loses its two events
    for (int k = 0; k < 2; ++k) {
      f = fire();
      classify(f);
      expected_[5].miss += 1;
      expected_[5].run += 1;
      settle_fire(f);
    }
    expected_[5].block = 0;
    check_counters("fire 5");
    bench_.check(led_.read(KP_LED_ALARM_MISS) == (missing | (1u << 5)), "channel 5 MISS");

    // Fire 6: with LED_AVG 0, TRACK and a reference, a good event of a
    // channel in MISS completes no block and starts no update
    led_.write(KP_LED_AVG, 0);
    led_.write(KP_LED_REF(5), 9000);
    led_.write(KP_LED_CTRL, KP_LED_CTRL_TRACK);
    f = fire();
    classify(f);
    led_trigger(5, f);
    tap(5, f + kTapFrom + 5, 5000);
    expected_[5].run = 0;
    settle_fire(f);
    check_counters("fire 6");
    bench_.check(led_.read(KP_LED_STATUS) == 0, "a channel in MISS became pending");
    led_.run_until(f + kService + 2 * kUpdateLag);
    bench_.check(led_.read(KP_LED_GAIN(5)) == led::kGainOne, "a channel in MISS was updated");
    bench_.check(led_.read(KP_LED_MEAN(5)) == 0, "a channel in MISS ended a block");

    // Clearing MISS of channels 0 and 5 clears their runs; 5 starts a new block
    led_.write(KP_LED_ALARM_MISS, 0x0021);
    expected_[0].run = 0;
    expected_[5].run = 0;
    bench_.check(led_.read(KP_LED_ALARM_MISS) == (missing & ~1u), "MISS not cleared");
    led_.write(KP_LED_ALARM_MISS, missing);
    for (int c : {3, 4, 7, 8, 12, 13, 14, 15}) expected_[c].run = 0;
    bench_.check(led_.read(KP_LED_ALARM_MISS) == 0 && !led_.irq(), "alarms not cleared");
    check_counters("after the clears");

    led_.write(KP_LED_AVG, 2);
    std::vector<int64_t> totals;
    for (int k = 0; k < 4; ++k) {
      f = fire();
      classify(f);
      const int32_t total = 3000 + static_cast<int32_t>(bench_.below(3000));
      led_trigger(5, f);
      tap(5, f + kTapFrom + 5, total);
      totals.push_back(total);
      settle_fire(f);
    }
    // Channel 0 misses three more fires and is in MISS again
    bench_.check(led_.read(KP_LED_ALARM_MISS) == missing, "MISS after three more misses");
    const uint32_t mean = mean_of(totals);
    bench_.check(led_.read(KP_LED_MEAN(5)) == mean, "LED_MEAN of the block after the clear");
    bench_.check(led_.read(KP_LED_STATUS) == (1u << 5), "channel 5 not pending");
    led_.run_until(f + kService + kUpdateLag + 10);
    const led::Update update = led::update_gain(mean, 9000, led::kGainOne, 0, 0, 0xFFFF);
    bench_.check(led_.read(KP_LED_GAIN(5)) == update.gain, "channel 5 not updated after the clear");

    // A block that ends before the decision of a fire that then sets MISS
    // loses its pending bit
    led_.write(KP_LED_ALARM_MISS, 0xFFFF);
    led_.write(KP_LED_AVG, 0);
    led_.write(KP_LED_MISS_LIMIT, 1);
    led_.write(KP_LED_REF(12), 7000);
    f = fire();
    for (int c = 0; c < kChannels; ++c) {
      if (c != 12 && c != 10) good(c, f, 1000);
    }
    tap(12, f + kDelay + 2, 4000);
    led_.run_until(f + kDecide - 2);
    bench_.check(led_.read(KP_LED_STATUS) == (1u << 12), "channel 12 not pending before MISS");
    led_.run_until(f + kDecide + 2);
    bench_.check(led_.read(KP_LED_STATUS) == 0, "MISS left channel 12 pending");
    bench_.check(led_.read(KP_LED_ALARM_MISS) == (1u << 12), "channel 12 not in MISS");
    led_.run_until(f + kService + 2 * kUpdateLag);
    bench_.check(led_.read(KP_LED_GAIN(12)) == led::kGainOne, "channel 12 updated in MISS");
    led_.read_page();
  }

  // Fires with random settings and random outcomes on every channel, and
  // register traffic between them
  void test_random() {
    setup();
    const int fires = 160;
    for (int c = 0; c < kChannels; ++c) {
      led_.write(KP_LED_REF(c), 1000 + static_cast<uint32_t>(bench_.below(20000)));
    }
    led_.write(KP_LED_CTRL, KP_LED_CTRL_TRACK);
    led_.write(KP_LED_MISS_LIMIT, 4);
    for (int k = 0; k < fires; ++k) {
      const uint32_t mask = bench_.chance(80) ? 0xFFFFu : static_cast<uint32_t>(bench_.random()) & 0xFFFFu;
      const uint32_t delay = static_cast<uint32_t>(bench_.below(bench_.chance(50) ? 64 : 2048));
      const uint32_t window = 1 + static_cast<uint32_t>(bench_.below(bench_.chance(50) ? 32 : 255));
      led_.write(KP_LED_MASK, mask);
      led_.write(KP_LED_DELAY, delay);
      led_.write(KP_LED_WINDOW, window);
      if (bench_.chance(30)) led_.write(KP_LED_AVG, static_cast<uint32_t>(bench_.below(4)));
      // A limit at or below a run would never be reached, which the
      // specification leaves open, so the limit only rises above every run
      if (bench_.chance(20)) {
        const uint32_t limit = static_cast<uint32_t>(bench_.below(6));
        bool above = true;
        for (int c = 0; c < kChannels; ++c) above = above && led_.model().channel(c).run < limit;
        if (above || limit == 0) led_.write(KP_LED_MISS_LIMIT, limit);
      }
      if (bench_.chance(20)) led_.write(KP_LED_SMOOTH, static_cast<uint32_t>(bench_.below(8)));
      if (bench_.chance(10)) {
        const uint32_t low = static_cast<uint32_t>(bench_.below(3000));
        led_.write(KP_LED_GAIN_MIN, 0x2000 + low);
        led_.write(KP_LED_GAIN_MAX, 0x6000 - low);
      }
      if (bench_.chance(15)) {
        const uint32_t low = static_cast<uint32_t>(bench_.below(5000));
        led_.write(KP_LED_LOW, low);
        led_.write(KP_LED_HIGH, low + 500 + static_cast<uint32_t>(bench_.below(50000)));
      }
      if (bench_.chance(10)) {
        led_.write(KP_LED_REF(static_cast<int>(bench_.below(kChannels))),
                   bench_.chance(20) ? 0 : 1000 + static_cast<uint32_t>(bench_.below(20000)));
      }
      if (bench_.chance(10)) {
        const uint32_t track = bench_.chance(70) ? KP_LED_CTRL_TRACK : 0;
        led_.write(KP_LED_CTRL, track);
      }

      const int64_t f = fire();
      const int64_t first = f + delay;
      std::vector<int> lit;
      for (int c = 0; c < kChannels; ++c) {
        if (!((mask >> c) & 1u)) continue;
        const unsigned pick = static_cast<unsigned>(bench_.below(100));
        if (pick < 60) {
          led_trigger_at(c, first + static_cast<int64_t>(bench_.below(window)));
          lit.push_back(c);
          if (bench_.chance(10)) {
            led_.trigger(c, first + static_cast<int64_t>(bench_.below(window)), 1);
          }
        } else if (pick < 75) {
          const int64_t n = first + static_cast<int64_t>(bench_.below(window));
          led_.inside(c, n, n + static_cast<int64_t>(bench_.below(5)));
        } else if (pick < 85) {
          // Just outside the window
          if (bench_.chance(50)) {
            led_.inside(c, first - 3, first - 1);
          } else {
            led_.trigger(c, first + window, 0);
          }
        }
      }
      // LED events admitted after the decision edge, so that the order of
      // the run's steps does not hang on the tap's lag
      const int64_t decide = first + window + led::kDecideLag;
      led_.noise.tap_percent = 5;
      led_.run_until(decide + led::kTapSlack + 1);
      int64_t at = decide + led::kTapSlack + 1 + static_cast<int64_t>(bench_.below(100));
      for (int c : lit) {
        at = tap(c, at, random_total(), random_reasons(), bench_.chance(5)) + 1 +
             static_cast<int64_t>(bench_.below(20));
        if (bench_.chance(10)) tap(c, at + 3, random_total());
      }
      led_.run_until(at + 50);
      led_.noise.tap_percent = 0;
      led_.idle(2 * led::kTapSlack);

      // Reads and W1C writes away from the tap
      for (int i = 0; i < 12; ++i) {
        const uint32_t addr = bench_.chance(50)
                                  ? KP_LED_CH(0) + 4 * static_cast<uint32_t>(bench_.below(128))
                                  : KP_LED_CTRL + 4 * static_cast<uint32_t>(bench_.below(20));
        led_.read(addr);
      }
      if (bench_.chance(20)) {
        led_.write(KP_LED_ALARM_MISS, led_.model().alarm_miss() &
                                          static_cast<uint32_t>(bench_.random()));
      }
      if (bench_.chance(20)) {
        led_.write(KP_LED_ALARM_RANGE, static_cast<uint32_t>(bench_.random()) & 0xFFFFu);
      }
      if (!led_.model().track() && bench_.chance(20)) {
        led_.write(KP_LED_GAIN(static_cast<int>(bench_.below(kChannels))),
                   0x2000 + static_cast<uint32_t>(bench_.below(0x4000)));
      }
    }
    led_.run_until(led_.model().last_fire() + kMinGap);
    led_.read_page();
    uint32_t updates = 0;
    for (const led::Start& start : led_.model().starts()) updates += !start.cancelled;
    std::printf("%u updates, MISS %04x, RANGE %04x\n", updates, led_.model().alarm_miss(),
                led_.model().alarm_range());
    bench_.check(updates > 20, "only %u updates in the random run", updates);
  }

  void led_trigger_at(int c, int64_t t) {
    led_.trigger(c, t, static_cast<int>(bench_.below(2)));
    led_.inside(c, t - 2, t + 30);
  }

  int32_t random_total() {
    if (bench_.chance(5)) return static_cast<int32_t>(bench_.random());
    return 1 + static_cast<int32_t>(bench_.below(60000));
  }

  uint32_t random_reasons() {
    if (bench_.chance(80)) return 0;
    return bench_.chance(50) ? 1u << bench_.below(8)
                             : static_cast<uint32_t>(bench_.random()) & 0xFFu;
  }

  // The edges at which an event at the tap takes effect
  void test_tap_timing() {
    setup();
    led_.strict_tap = true;
    const int64_t lag = led::kTapLag;
    led_.write(KP_LED_AVG, 1);
    led_.write(KP_LED_HIGH, 100000);

    // LED_BLOCK at the event's edge and LED_OUTLIER one edge after it
    int64_t f = fire();
    led_trigger(0, f);
    led_trigger(1, f);
    const int64_t a = tap(0, f + 500, 1000);
    const int64_t b = tap(1, f + 600, 200000);
    const uint32_t block_before = led_.access_at(a + lag, false, KP_LED_BLOCK(0)).rdata;
    const uint32_t block_after = led_.access_at(a + lag + 2, false, KP_LED_BLOCK(0)).rdata;
    const uint32_t outlier_before = led_.access_at(b + lag - 1, false, KP_LED_OUTLIER(1)).rdata;
    const uint32_t outlier_after = led_.access_at(b + lag + 1, false, KP_LED_OUTLIER(1)).rdata;
    bench_.check(block_before == 0 && block_after == 1,
                 "LED_BLOCK %u read at the tap edge, %u two edges later", block_before,
                 block_after);
    bench_.check(outlier_before == 0 && outlier_after == 1,
                 "LED_OUTLIER %u read before the tap edge, %u one edge after", outlier_before,
                 outlier_after);

    // LED_MEAN and the pending bit at the block's last event
    f = fire();
    led_trigger(0, f);
    led_.write(KP_LED_REF(0), 4000);
    led_.write(KP_LED_CTRL, KP_LED_CTRL_TRACK);
    const int64_t c = tap(0, f + 500, 1003);
    const uint32_t mean_before = led_.access_at(c + lag, false, KP_LED_MEAN(0)).rdata;
    const uint32_t status_after = led_.access_at(c + lag + 2, false, KP_LED_STATUS).rdata;
    const uint32_t mean_after = led_.read(KP_LED_MEAN(0));
    bench_.check(mean_before == 0 && mean_after == 1001 && status_after == 1,
                 "LED_MEAN %u read at the tap edge, %u later, LED_STATUS %08x two edges after",
                 mean_before, mean_after, status_after);

    // A block that ends after f + 4096 starts its update at the next edge
    led_.run_until(f + kService + 2 * kUpdateLag);
    led_.write(KP_LED_AVG, 0);
    led_.write(KP_LED_REF(1), 3000);
    f = fire();
    led_trigger(1, f);
    const int64_t d = tap(1, f + kService + 200, 2000);
    led_.run_until(d + lag + kUpdateLag + 20);
    const led::Update update = led::update_gain(2000, 3000, led::kGainOne, 0, 0, 0xFFFF);
    bool placed = false;
    for (const led::GainChange& change : led_.gain_changes()) {
      placed = placed || (change.channel == 1 && change.edge == d + lag + 1 + kUpdateLag &&
                          change.value == update.gain);
    }
    bench_.check(placed, "late block of channel 1 not written to %04x at edge %" PRId64,
                 update.gain, d + lag + 1 + kUpdateLag);

    // MISS set by an event that is not good, and irq_led with it
    led_.write(KP_LED_MISS_LIMIT, 1);
    led_.write(KP_LED_MASK, 1u << 2);
    f = fire();
    led_trigger(2, f);
    const int64_t e = tap(2, f + 500, 1000, 0x04);
    led_.run_until(e + lag);
    bench_.check(!led_.irq(), "irq_led high before the MISS edge");
    led_.cycle();
    bench_.check(led_.irq(), "irq_led low after the MISS edge");
  }
};

}  // namespace

int main(int argc, char** argv) {
  TrackBench bench(argc, argv);
  return bench.run();
}
