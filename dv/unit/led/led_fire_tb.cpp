// Unit testbench of kp_led: fires, windows and the LED registers
#include <string>
#include <vector>

#include "led_bench.h"

namespace {

using led::kChannels;
using led::kMinGap;

constexpr uint64_t kMaxCycles = 3000000;

class FireBench {
 public:
  FireBench(int argc, char** argv) : led_(argc, argv, "kp_led", kMaxCycles), bench_(led_.bench()) {}

  int run() {
    return kp::run_tests(
        bench_,
        {
            {"periodic", [this] { test_periodic(); }},
            {"command", [this] { test_command(); }},
            {"width", [this] { test_width(); }},
            {"window", [this] { test_window(); }},
            {"registers", [this] { test_registers(); }},
        },
        [this] {
          return ", " + std::to_string(led_.accesses_checked()) + " accesses and " +
                 std::to_string(fires_checked_) + " fires checked";
        });
  }

 private:
  led::LedBench led_;
  kp::Bench<Vdut>& bench_;
  uint64_t fires_checked_ = 0;

  // ------------------------------------------------------------ helpers

  // Fire edges seen at the port: led_fire is first sampled high at f + 1
  std::vector<int64_t> seen_fires(int64_t from) const {
    std::vector<int64_t> fires;
    for (const led::Run& run : led_.fire_runs()) {
      if (run.first - 1 >= from) fires.push_back(run.first - 1);
    }
    return fires;
  }

  void check_fires(int64_t from, const std::vector<int64_t>& expected, const char* what) {
    const std::vector<int64_t> fires = seen_fires(from);
    bool same = fires.size() == expected.size();
    for (size_t i = 0; same && i < fires.size(); ++i) same = fires[i] == expected[i];
    bench_.check(same, "%s: %zu fires seen, %zu expected (first seen %" PRId64 ", expected %" PRId64
                 ")", what, fires.size(), expected.size(), fires.empty() ? -1 : fires[0],
                 expected.empty() ? -1 : expected[0]);
    fires_checked_ += expected.size();
  }

  int64_t fire_command() {
    const led::Answer answer = led_.access(true, KP_LED_FIRE, KP_LED_FIRE_GO);
    bench_.check(!answer.error, "FIRE refused at edge %" PRId64, led_.last_completion());
    return led_.last_completion();
  }

  uint32_t fires_register() { return led_.read(KP_LED_FIRES); }

  // ------------------------------------------------------------ tests

  // ENABLE with LED_PERIOD 8,192 and a large period; ENABLE set again and a
  // period shortened while it runs
  void test_periodic() {
    led_.reset(2);
    led_.access(true, KP_LED_CTRL, KP_LED_CTRL_ENABLE);
    const int64_t enabled = led_.last_completion();
    led_.run_until(enabled + 5 * 8192 + 10);
    std::vector<int64_t> expected;
    for (int k = 1; k <= 5; ++k) expected.push_back(enabled + 8192 * k);
    check_fires(enabled, expected, "LED_PERIOD 8192");
    bench_.check(fires_register() == 5, "LED_FIRES after five periods");

    // A large period written between fires applies to the next
    const int64_t last = expected.back();
    led_.write(KP_LED_PERIOD, 100003);
    led_.run_until(last + 3 * 100003 + 10);
    check_fires(last + 1, {last + 100003, last + 2 * 100003, last + 3 * 100003},
                "LED_PERIOD 100003");

    // Shortened well past the new period: the fire comes at the next edge
    const int64_t long_fire = last + 3 * 100003;
    led_.access_at(long_fire + 20000, true, KP_LED_PERIOD, 8192);
    led_.run_until(long_fire + 20000 + 8192 + 10);
    check_fires(long_fire + 1, {long_fire + 20001, long_fire + 20001 + 8192},
                "period shortened");

    // ENABLE cleared, then set again: the period counts from the write
    const int64_t base = long_fire + 20001 + 8192;
    led_.access_at(base + 100, true, KP_LED_CTRL, 0);
    led_.access_at(base + 9000, true, KP_LED_CTRL, KP_LED_CTRL_ENABLE);
    // ENABLE written while set does not restart the period
    led_.access_at(base + 9000 + 4000, true, KP_LED_CTRL, KP_LED_CTRL_ENABLE);
    led_.run_until(base + 9000 + 2 * 8192 + 10);
    check_fires(base + 1, {base + 9000 + 8192, base + 9000 + 2 * 8192}, "ENABLE set again");

    // A command restarts the period; ENABLE set from 0 before the last fire
    // counts from that fire
    const int64_t periodic = base + 9000 + 2 * 8192;
    const int64_t command = periodic + 8192 + 3;
    led_.write(KP_LED_PERIOD, 9000);
    led_.access_at(command, true, KP_LED_FIRE, KP_LED_FIRE_GO);
    led_.access_at(command + 50, true, KP_LED_CTRL, 0);
    led_.access_at(command + 60, true, KP_LED_CTRL, KP_LED_CTRL_ENABLE);
    led_.run_until(command + 60 + 9000 + 200);
    check_fires(periodic + 1, {command, command + 60 + 9000}, "command restart");

    // Largest period: accepted, and no fire within the test
    led_.write(KP_LED_PERIOD, 0xFFFFFFFFu);
    const int64_t quiet = led_.edge();
    led_.run_until(quiet + 30000);
    check_fires(quiet, {}, "largest period");
  }

  // FIRE 8,191 and 8,192 edges after a fire, during a window, a write of 0,
  // and a command on the edge of a periodic fire
  void test_command() {
    led_.reset(3);
    led_.write(KP_LED_DELAY, 1500);
    led_.write(KP_LED_WINDOW, 255);
    led_.write(KP_LED_MASK, 0x00FF);
    const int64_t first = fire_command();
    const uint32_t fires = fires_register();
    bench_.check(fires == 1, "LED_FIRES %u after one command", fires);

    const led::Answer zero = led_.access(true, KP_LED_FIRE, 0);
    bench_.check(!zero.error, "FIRE write of 0 refused");
    bench_.check(led_.read(KP_LED_FIRE) == 0, "LED_FIRE reads non-zero");

    // During the window and at 8,191 edges: refused
    for (int64_t offset : {int64_t{20}, int64_t{1500 + 100}, kMinGap - 1}) {
      const led::Answer answer = led_.access_at(first + offset, true, KP_LED_FIRE, KP_LED_FIRE_GO);
      bench_.check(answer.error, "FIRE %" PRId64 " edges after a fire accepted", offset);
    }
    // The first edge after a refusal at 8,191, then exactly 8,192 after a fire
    const int64_t second = first + kMinGap + 1;
    const int64_t third = second + kMinGap;
    for (int64_t edge : {second, third}) {
      const led::Answer accepted = led_.access_at(edge, true, KP_LED_FIRE, KP_LED_FIRE_GO);
      bench_.check(!accepted.error, "FIRE %" PRId64 " edges after a fire refused",
                   edge == third ? kMinGap : kMinGap + 1);
    }
    led_.run_until(third + 10);
    check_fires(first, {first, second, third}, "commands");
    bench_.check(fires_register() == 3, "LED_FIRES after three commands");

    // A command at the edge of a periodic fire is one fire
    led_.write(KP_LED_PERIOD, 8192);
    led_.access_at(third + 5000, true, KP_LED_CTRL, KP_LED_CTRL_ENABLE);
    const int64_t due = third + 5000 + 8192;
    const led::Answer both = led_.access_at(due, true, KP_LED_FIRE, KP_LED_FIRE_GO);
    bench_.check(!both.error, "FIRE on a periodic fire edge refused");
    led_.run_until(due + 8192 + 10);
    check_fires(third + 1, {due, due + 8192}, "command on a periodic edge");
    bench_.check(fires_register() == 5, "LED_FIRES after a shared edge");
  }

  // led_fire width, LED_TIME from time_now, settings taken after f - 1
  void test_width() {
    led_.reset(2);
    led_.write(KP_LED_PERIOD, 8192);
    for (uint32_t width : {1u, 2u, 255u, 17u}) {
      led_.write(KP_LED_WIDTH, width);
      const int64_t fire = fire_command();
      led_.run_until(fire + 300);
      const std::vector<led::Run>& runs = led_.fire_runs();
      const bool placed = !runs.empty() && runs.back().first == fire + 1;
      bench_.check(placed && runs.back().last == fire + static_cast<int64_t>(width),
                   "width %u: led_fire high at edges %" PRId64 " to %" PRId64, width,
                   runs.empty() ? -1 : runs.back().first, runs.empty() ? -1 : runs.back().last);
      const uint64_t stamp = (led_.time_base + static_cast<uint64_t>(fire)) & led::kTimeMask;
      const uint32_t low = led_.read(KP_LED_TIME_LO);
      const uint32_t high = led_.read(KP_LED_TIME_HI);
      bench_.check(low == static_cast<uint32_t>(stamp) && high == (stamp >> 32),
                   "LED_TIME %04x%08x, expected %012" PRIx64, high, low, stamp);
      ++fires_checked_;
      led_.run_until(fire + kMinGap);
      // A jump of the time counter, as a time load makes
      led_.time_base += bench_.random() & 0xFFFFFFFFFFu;
    }

    // WIDTH written at f - 1 applies to that fire, at f to the next
    led_.access(true, KP_LED_CTRL, KP_LED_CTRL_ENABLE);
    const int64_t enabled = led_.last_completion();
    const int64_t fire = enabled + 8192;
    led_.access_at(fire - 1, true, KP_LED_WIDTH, 5);
    led_.access_at(fire + 8192, true, KP_LED_WIDTH, 9);
    led_.run_until(fire + 2 * 8192 + 20);
    const std::vector<led::Run>& runs = led_.fire_runs();
    const size_t count = runs.size();
    bench_.check(count >= 3 && runs[count - 3].first == fire + 1 &&
                     runs[count - 3].last == fire + 5 && runs[count - 2].first == fire + 8193 &&
                     runs[count - 2].last == fire + 8192 + 5 &&
                     runs[count - 1].first == fire + 2 * 8192 + 1 &&
                     runs[count - 1].last == fire + 2 * 8192 + 9,
                 "WIDTH written at f - 1 and f");
    bench_.check(fires_register() == 7, "LED_FIRES %u", fires_register());
  }

  // Window and dead levels per channel, and settings written during a window
  void test_window() {
    led_.reset(2);
    struct Setting {
      uint32_t delay;
      uint32_t window;
      uint32_t mask;
    };
    std::vector<Setting> settings = {
        {0, 1, 0xFFFF}, {2047, 255, 0x8001}, {0, 255, 0x00F0}, {2047, 1, 0x0100}, {5, 16, 0}};
    for (int i = 0; i < 6; ++i) {
      settings.push_back({static_cast<uint32_t>(bench_.below(2048)),
                          1 + static_cast<uint32_t>(bench_.below(255)),
                          static_cast<uint32_t>(bench_.random()) & 0xFFFFu});
    }
    for (const Setting& setting : settings) {
      led_.write(KP_LED_DELAY, setting.delay);
      led_.write(KP_LED_WINDOW, setting.window);
      led_.write(KP_LED_MASK, setting.mask);
      led_.forget_observations();
      const int64_t fire = fire_command();
      // Other settings during the window apply to the next fire only
      led_.run_until(fire + setting.delay + 12);
      led_.write(KP_LED_DELAY, static_cast<uint32_t>(bench_.below(2048)));
      led_.write(KP_LED_WINDOW, 1 + static_cast<uint32_t>(bench_.below(255)));
      led_.write(KP_LED_MASK, static_cast<uint32_t>(bench_.random()) & 0xFFFFu);
      led_.run_until(fire + kMinGap);
      check_window(fire, setting.delay, setting.window, setting.mask);
    }

    // Settings written at f - 1 take effect in that fire, at f in the next
    led_.write(KP_LED_DELAY, 100);
    led_.write(KP_LED_WINDOW, 3);
    led_.write(KP_LED_MASK, 0x00FF);
    led_.write(KP_LED_PERIOD, 8192);
    led_.access(true, KP_LED_CTRL, KP_LED_CTRL_ENABLE);
    const int64_t fire = led_.last_completion() + 8192;
    led_.access_at(fire - 1, true, KP_LED_DELAY, 40);
    led_.forget_observations();
    led_.run_until(fire + 1000);
    check_window(fire, 40, 3, 0x00FF);
    led_.access_at(fire + 8190, true, KP_LED_WINDOW, 7);
    led_.access_at(fire + 8192, true, KP_LED_MASK, 0x0C30);
    led_.forget_observations();
    led_.run_until(fire + 8192 + 1000);
    check_window(fire + 8192, 40, 7, 0x00FF);
  }

  void check_window(int64_t fire, uint32_t delay, uint32_t window, uint32_t mask) {
    for (int c = 0; c < kChannels; ++c) {
      const std::vector<led::Run>& windows = led_.window_runs(c);
      const std::vector<led::Run>& dead = led_.dead_runs(c);
      if (!((mask >> c) & 1u)) {
        bench_.check(windows.empty() && dead.empty(), "channel %d outside mask %04x has a window",
                     c, mask);
        continue;
      }
      const int64_t first = fire + delay;
      const int64_t last = first + window - 1;
      bench_.check(windows.size() == 1 && windows[0].first == first + led::kTriggerLag &&
                       windows[0].last == last + led::kTriggerLag,
                   "channel %d delay %u window %u: led_window at %" PRId64 " to %" PRId64, c,
                   delay, window, windows.empty() ? -1 : windows[0].first,
                   windows.empty() ? -1 : windows[0].last);
      bench_.check(dead.size() == 1 && dead[0].first == first + led::kInsideLag &&
                       dead[0].last == last + led::kInsideLag,
                   "channel %d delay %u window %u: led_dead at %" PRId64 " to %" PRId64, c,
                   delay, window, dead.empty() ? -1 : dead[0].first,
                   dead.empty() ? -1 : dead[0].last);
    }
  }

  // Reset values, refusals, read-only words and the edges of the region
  void test_registers() {
    led_.reset(2);
    const std::pair<uint32_t, uint32_t> resets[] = {
        {KP_LED_CTRL, 0},      {KP_LED_PERIOD, 8192},       {KP_LED_WIDTH, 1},
        {KP_LED_WINDOW, 1},    {KP_LED_HIGH, 0x7FFFFFFF},   {KP_LED_GAIN_MAX, 0xFFFF},
        {KP_LED_GAIN(0), 0x4000}, {KP_LED_GAIN(15), 0x4000}, {KP_LED_STATUS, 0},
        {KP_LED_FIRES, 0},     {KP_LED_MISS_LIMIT, 0},     {KP_LED_REF(7), 0}};
    for (const auto& reset : resets) {
      const uint32_t value = led_.read(reset.first);
      bench_.check(value == reset.second, "%05x reads %08x after reset, expected %08x",
                   reset.first, value, reset.second);
    }
    led_.read_page();

    struct Refusal {
      uint32_t addr;
      uint32_t value;
      bool refused;
    };
    const Refusal refusals[] = {
        {KP_LED_PERIOD, 0, true},        {KP_LED_PERIOD, 1, true},
        {KP_LED_PERIOD, 8191, true},     {KP_LED_PERIOD, 8192, false},
        {KP_LED_PERIOD, 0xFFFFFFFF, false}, {KP_LED_PERIOD, 123456, false},
        {KP_LED_WIDTH, 0, true},         {KP_LED_WIDTH, 255, false},
        {KP_LED_WIDTH, 1, false},        {KP_LED_WINDOW, 0, true},
        {KP_LED_WINDOW, 255, false},     {KP_LED_WINDOW, 1, false},
        {KP_LED_AVG, 10, false},         {KP_LED_AVG, 11, true},
        {KP_LED_AVG, 15, true},          {KP_LED_AVG, 0, false},
        {KP_LED_DELAY, 2047, false},     {KP_LED_SMOOTH, 7, false},
        {KP_LED_LOW, 0x80000000, false}, {KP_LED_HIGH, 0xFFFFFFFF, false},
        {KP_LED_GAIN_MIN, 0xFFFF, false}, {KP_LED_MISS_LIMIT, 0xFFFF, false},
    };
    for (const Refusal& refusal : refusals) {
      const uint32_t before = led_.read(refusal.addr);
      const led::Answer answer = led_.access(true, refusal.addr, refusal.value);
      bench_.check(answer.error == refusal.refused, "write of %08x to %05x: error %d", refusal.value,
                   refusal.addr, answer.error);
      const uint32_t after = led_.read(refusal.addr);
      if (refusal.refused) {
        bench_.check(after == before, "refused write changed %05x to %08x", refusal.addr, after);
      }
    }

    // SCALE changes only with RUN clear and no slot held
    led_.write(KP_LED_CTRL, KP_LED_CTRL_SCALE | KP_LED_CTRL_TRACK);
    led_.write(KP_LED_CTRL, 0);
    for (int held = 1; held < 4; ++held) {
      led_.write(KP_LED_CTRL, KP_LED_CTRL_SCALE);
      led_.run = held & 1;
      led_.slot_held = held & 2;
      const led::Answer clear = led_.access(true, KP_LED_CTRL, KP_LED_CTRL_TRACK);
      bench_.check(clear.error, "SCALE cleared with run %d held %d", led_.run, led_.slot_held);
      bench_.check(led_.read(KP_LED_CTRL) == KP_LED_CTRL_SCALE, "refused LED_CTRL write changed it");
      const led::Answer keep = led_.access(true, KP_LED_CTRL, KP_LED_CTRL_SCALE | KP_LED_CTRL_TRACK);
      bench_.check(!keep.error, "LED_CTRL write that keeps SCALE refused");
      led_.run = false;
      led_.slot_held = false;
      led_.write(KP_LED_CTRL, 0);
      led_.run = held & 1;
      led_.slot_held = held & 2;
      const led::Answer set = led_.access(true, KP_LED_CTRL, KP_LED_CTRL_SCALE);
      bench_.check(set.error, "SCALE set with run %d held %d", led_.run, led_.slot_held);
      const led::Answer other = led_.access(true, KP_LED_CTRL, KP_LED_CTRL_TRACK);
      bench_.check(!other.error, "LED_CTRL write without SCALE refused under run or held");
      led_.run = false;
      led_.slot_held = false;
      led_.write(KP_LED_CTRL, 0);
    }

    // Read-only words ignore writes
    for (uint32_t addr : {KP_LED_FIRES, KP_LED_TIME_LO, KP_LED_TIME_HI, KP_LED_STATUS,
                          KP_LED_MEAN(3), KP_LED_MISS(3), KP_LED_BUSY(3), KP_LED_OUTLIER(3),
                          KP_LED_RUN(3), KP_LED_BLOCK(3)}) {
      const uint32_t before = led_.read(addr);
      const led::Answer answer = led_.access(true, addr, 0xFFFFFFFFu);
      bench_.check(!answer.error, "write to read-only %05x refused", addr);
      bench_.check(led_.read(addr) == before, "write to read-only %05x changed it", addr);
    }

    // Unnamed words of the page read 0 and ignore writes; past the page every
    // access is refused
    for (uint32_t addr = KP_LED_STATUS + 4; addr < KP_LED_CH(0); addr += 4) {
      const led::Answer answer = led_.access(true, addr, 0xFFFFFFFFu);
      bench_.check(!answer.error, "write to unnamed %05x refused", addr);
      bench_.check(led_.read(addr) == 0, "unnamed %05x reads non-zero", addr);
    }
    for (uint32_t addr = KP_LED_PAGE_END + 1; addr <= KP_LED_REGION_END; addr += 4) {
      const led::Answer write = led_.access(true, addr, 0xFFFFFFFFu);
      const led::Answer read = led_.access(false, addr);
      bench_.check(write.error && read.error, "%05x beyond the page answered without error",
                   addr);
    }
    led_.read_page();

    // Named words with every value
    for (int i = 0; i < 400; ++i) {
      const uint32_t addr = bench_.chance(70)
                                ? KP_LED_CTRL + 4 * static_cast<uint32_t>(bench_.below(20))
                                : KP_LED_CH(0) + 4 * static_cast<uint32_t>(bench_.below(128));
      uint32_t value = static_cast<uint32_t>(bench_.random());
      if (addr == KP_LED_FIRE || addr == KP_LED_ALARM_MISS) value = 0;
      led_.access(bench_.chance(50), addr, value);
    }
    led_.read_page();
  }
};

}  // namespace

int main(int argc, char** argv) {
  FireBench bench(argc, argv);
  return bench.run();
}
