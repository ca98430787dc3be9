// Unit testbench of kp_led_engine, against the update arithmetic of led_model.h
#include <cinttypes>
#include <string>
#include <utility>
#include <vector>

#include "Vdut.h"
#include "kp_tb.h"
#include "led_model.h"

namespace {

constexpr uint64_t kMaxCycles = 40000000;
constexpr int64_t kDoneLag = led::kUpdateLag;
constexpr int kRandomPairs = 300000;
constexpr uint64_t kFull = 0xFFFFFFFFu;

struct Operands {
  uint32_t mean = 1;
  uint32_t ref = 0;
  uint32_t gain = led::kGainOne;
  uint32_t smooth = 0;
  uint32_t gain_min = 0;
  uint32_t gain_max = 0xFFFF;
};

// Inverse of an odd value modulo 2^14
uint32_t odd_inverse(uint32_t value) {
  uint32_t inverse = value;
  for (int i = 0; i < 5; ++i) inverse *= 2u - value * inverse;
  return inverse & 0x3FFFu;
}

// Exact check of the target by its definition, independent of the division
bool target_holds(uint32_t mean, uint32_t ref, uint32_t target) {
  using Wide = unsigned __int128;
  const Wide scaled = static_cast<Wide>(ref) << 14;
  if (static_cast<Wide>(mean) * target > scaled) return false;
  return target == 0xFFFF || static_cast<Wide>(mean) * (target + 1) > scaled;
}

class EngineBench {
 public:
  EngineBench(int argc, char** argv)
      : bench_(argc, argv, "kp_led_engine", kMaxCycles), dut_(*bench_.dut) {}

  int run() {
    return kp::run_tests(
        bench_,
        {
            {"corners", [this] { test_corners(); }},
            {"random", [this] { test_random(); }},
            {"smooth", [this] { test_smooth(); }},
            {"clamp", [this] { test_clamp(); }},
            {"timing", [this] { test_timing(); }},
        },
        [this] { return ", " + std::to_string(results_checked_) + " results checked"; });
  }

 private:
  kp::Bench<Vdut> bench_;
  Vdut& dut_;

  int64_t edge_ = 0;  // number of the coming edge
  bool active_ = false;
  int64_t start_edge_ = 0;
  int64_t cancel_edge_ = -1;
  Operands current_;
  bool result_seen_ = false;
  uint64_t results_checked_ = 0;
  uint64_t cancels_checked_ = 0;

  // ------------------------------------------------------------ cycle

  bool idle_at(int64_t edge) const {
    if (!active_) return true;
    if (cancel_edge_ >= 0) return edge > cancel_edge_;
    return edge > start_edge_ + kDoneLag;
  }

  void drive_operands(const Operands& ops) {
    dut_.mean = ops.mean;
    dut_.ref_level = ops.ref;
    dut_.gain = static_cast<uint16_t>(ops.gain);
    dut_.smooth = static_cast<uint8_t>(ops.smooth);
    dut_.gain_min = static_cast<uint16_t>(ops.gain_min);
    dut_.gain_max = static_cast<uint16_t>(ops.gain_max);
  }

  // Operands change in every cycle but the start cycle, so that a result
  // taken from anything but the start cycle shows
  void scramble() {
    Operands noise;
    noise.mean = static_cast<uint32_t>(bench_.random());
    noise.ref = static_cast<uint32_t>(bench_.random());
    noise.gain = static_cast<uint32_t>(bench_.random()) & 0xFFFFu;
    noise.smooth = static_cast<uint32_t>(bench_.random()) & 7u;
    noise.gain_min = static_cast<uint32_t>(bench_.random()) & 0xFFFFu;
    noise.gain_max = static_cast<uint32_t>(bench_.random()) & 0xFFFFu;
    drive_operands(noise);
  }

  void cycle(bool start = false, const Operands& ops = Operands(), bool cancel = false) {
    if (start) {
      drive_operands(ops);
    } else {
      scramble();
    }
    dut_.start = start;
    dut_.cancel = cancel;
    bench_.settle();
    check_outputs(cancel);

    if (start) {
      bench_.check(idle_at(edge_), "testbench started the engine while busy at edge %" PRId64,
                   edge_);
      active_ = true;
      start_edge_ = edge_;
      cancel_edge_ = -1;
      current_ = ops;
      result_seen_ = false;
    } else if (cancel && active_ && cancel_edge_ < 0 && edge_ > start_edge_ &&
               edge_ <= start_edge_ + kDoneLag) {
      cancel_edge_ = edge_;
      ++cancels_checked_;
    }
    bench_.tick();
    ++edge_;
  }

  void check_outputs(bool cancel_now) {
    const bool running = active_ && edge_ > start_edge_ && edge_ <= start_edge_ + kDoneLag;
    const bool cancelled = cancel_edge_ >= 0 || (cancel_now && running);
    const bool cancel_cycle = cancel_now && running && cancel_edge_ < 0;
    const bool done_due = running && !cancelled && edge_ == start_edge_ + kDoneLag;

    // Busy is free only in the cycle of the cancel itself
    if (!cancel_cycle) {
      const bool busy_due = running && !cancelled;
      bench_.check(dut_.busy == busy_due, "busy %d, expected %d at edge %" PRId64
                   " (start %" PRId64 ")", dut_.busy, busy_due, edge_, start_edge_);
    }
    bench_.check(dut_.done == done_due, "done %d, expected %d at edge %" PRId64 " (start %" PRId64
                 ", cancel %" PRId64 ")", dut_.done, done_due, edge_, start_edge_, cancel_edge_);
    if (!done_due || !dut_.done) return;

    const Operands& ops = current_;
    const led::Update expected =
        led::update_gain(ops.mean, ops.ref, ops.gain, ops.smooth, ops.gain_min, ops.gain_max);
    bench_.check(target_holds(ops.mean, ops.ref, expected.target),
                 "reference target %u fails its definition for M %u R %u", expected.target,
                 ops.mean, ops.ref);
    bench_.check(dut_.target == expected.target && dut_.new_gain == expected.gain &&
                     dut_.range == expected.range,
                 "M %u R %u G %u smooth %u min %u max %u: target %u gain %u range %d, expected "
                 "%u %u %d",
                 ops.mean, ops.ref, ops.gain, ops.smooth, ops.gain_min, ops.gain_max, dut_.target,
                 dut_.new_gain, dut_.range, expected.target, expected.gain, expected.range);
    result_seen_ = true;
    ++results_checked_;
  }

  void reset(int cycles) {
    dut_.rst_n = 0;
    active_ = false;
    for (int i = 0; i < cycles; ++i) {
      scramble();
      dut_.start = static_cast<uint8_t>(bench_.below(2));
      dut_.cancel = static_cast<uint8_t>(bench_.below(2));
      bench_.settle();
      if (i > 0) bench_.check(!dut_.busy && !dut_.done, "busy or done in reset");
      bench_.tick();
    }
    dut_.rst_n = 1;
    edge_ = 0;
  }

  // Start an update at the first edge the engine allows, gap idle cycles later
  void submit(const Operands& ops, int gap = 0) {
    while (!idle_at(edge_)) cycle();
    for (int i = 0; i < gap; ++i) cycle();
    cycle(true, ops);
  }

  void drain() {
    while (!idle_at(edge_)) cycle();
    cycle();
    bench_.check(cancel_edge_ >= 0 || result_seen_, "last result never seen");
  }

  // ------------------------------------------------------------ operands

  // Uniform in the number of bits, min_bits to max_bits, then in the value
  uint32_t log_uniform(int min_bits, int max_bits = 32) {
    const int bits = min_bits + static_cast<int>(bench_.below(max_bits - min_bits + 1));
    if (bits == 0) return 0;
    const uint64_t top = uint64_t{1} << (bits - 1);
    return static_cast<uint32_t>(top | (bench_.random() & (top - 1)));
  }

  Operands random_rest(uint32_t mean, uint32_t ref) {
    Operands ops;
    ops.mean = mean;
    ops.ref = ref;
    ops.gain = static_cast<uint32_t>(bench_.random()) & 0xFFFFu;
    ops.smooth = static_cast<uint32_t>(bench_.below(8));
    const uint32_t a = static_cast<uint32_t>(bench_.random()) & 0xFFFFu;
    const uint32_t b = static_cast<uint32_t>(bench_.random()) & 0xFFFFu;
    switch (bench_.below(4)) {
      case 0:
        ops.gain_min = 0;
        ops.gain_max = 0xFFFF;
        break;
      case 1:
        ops.gain_min = std::max(a, b);
        ops.gain_max = std::min(a, b);
        break;
      default:
        ops.gain_min = std::min(a, b);
        ops.gain_max = std::max(a, b);
        break;
    }
    return ops;
  }

  // R values around the bisection's test M * g <= R * 2^14
  static void add_boundary(std::vector<std::pair<uint32_t, uint32_t>>& pairs, uint64_t mean,
                           uint64_t g) {
    if (mean == 0 || mean > kFull) return;
    const uint64_t product = mean * g;
    const uint64_t ceiling = (product + 0x3FFFu) >> 14;
    for (int64_t delta = -1; delta <= 1; ++delta) {
      const int64_t ref = static_cast<int64_t>(ceiling) + delta;
      if (ref >= 0 && ref <= static_cast<int64_t>(kFull))
        pairs.push_back({static_cast<uint32_t>(mean), static_cast<uint32_t>(ref)});
    }
  }

  // R * 2^14 - M * g = difference exactly, for odd g and a difference of 1 or -1
  static void add_odd_exact(std::vector<std::pair<uint32_t, uint32_t>>& pairs, uint64_t g,
                            int difference, uint64_t scale) {
    const uint32_t inverse = odd_inverse(static_cast<uint32_t>(g));
    const uint64_t base = (difference > 0 ? (0x4000u - inverse) : inverse) & 0x3FFFu;
    const uint64_t mean = base + 0x4000u * scale;
    if (mean == 0 || mean > kFull) return;
    const int64_t scaled = static_cast<int64_t>(mean * g) + difference;
    if (scaled < 0 || (scaled & 0x3FFF) != 0) return;
    const uint64_t ref = static_cast<uint64_t>(scaled) >> 14;
    if (ref <= kFull) pairs.push_back({static_cast<uint32_t>(mean), static_cast<uint32_t>(ref)});
  }

  std::vector<std::pair<uint32_t, uint32_t>> corner_pairs() {
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    const uint64_t means[] = {1,          2,          3,          0x3FFF,     0x4000,
                              0x4001,     0xFFFF,     0x10000,    0x7FFFFFFF, 0x80000000,
                              0x80000001, 0xFFFFFFFE, 0xFFFFFFFF, 12345,      0x55555555};
    for (uint64_t mean : means) {
      for (uint64_t ref : {uint64_t{0}, uint64_t{1}, uint64_t{2}, mean - 1, mean, mean + 1,
                           kFull, kFull - 1, uint64_t{0x80000000}, uint64_t{0x7FFFFFFF},
                           4 * mean - 1, 4 * mean, 4 * mean + 1}) {
        if (ref <= kFull) pairs.push_back({static_cast<uint32_t>(mean), static_cast<uint32_t>(ref)});
      }
    }

    // Targets at, one below and one above each power of two
    std::vector<uint64_t> targets;
    for (int bit = 0; bit <= 16; ++bit) {
      for (int64_t delta = -1; delta <= 1; ++delta) {
        const int64_t g = (int64_t{1} << bit) + delta;
        if (g >= 0 && g <= 0xFFFF) targets.push_back(static_cast<uint64_t>(g));
      }
    }
    for (uint64_t g : targets) {
      for (uint64_t mean : means) add_boundary(pairs, mean, g);
      // R * 2^14 = M * g exactly
      for (uint64_t mean : {uint64_t{0x4000}, uint64_t{0x40000}, uint64_t{0xFFFC000},
                            uint64_t{0x80000000}, uint64_t{0xFFFFC000}}) {
        if (((mean * g) >> 14) <= kFull && g > 0)
          pairs.push_back({static_cast<uint32_t>(mean), static_cast<uint32_t>((mean * g) >> 14)});
      }
      if (g % 2 == 1) {
        for (uint64_t scale : {uint64_t{0}, uint64_t{1}, uint64_t{77}, uint64_t{0x3FFFF},
                               (kFull >> 14) - 1}) {
          add_odd_exact(pairs, g, 1, scale);
          add_odd_exact(pairs, g, -1, scale);
        }
      }
    }

    // Products at a power of two and either side of it
    for (int bit = 30; bit <= 48; ++bit) {
      for (uint64_t g : {uint64_t{0xFFFF}, uint64_t{0x8000}, uint64_t{0x7FFF}, uint64_t{0xC001},
                         uint64_t{3}}) {
        const uint64_t mean = (uint64_t{1} << bit) / g;
        for (int64_t delta = -1; delta <= 1; ++delta) add_boundary(pairs, mean + delta, g);
      }
    }

    // R * 2^14 = M * 65535 and one either side, and the saturation edge at 65536
    for (uint64_t scale : {uint64_t{1}, uint64_t{2}, uint64_t{0x1234}, (kFull >> 14) - 1}) {
      const uint64_t mean = 0x4000u * scale;
      pairs.push_back({static_cast<uint32_t>(mean), static_cast<uint32_t>(0xFFFFu * scale)});
      add_odd_exact(pairs, 0xFFFF, 1, scale);
      add_odd_exact(pairs, 0xFFFF, -1, scale);
    }
    for (uint64_t mean : means) add_boundary(pairs, mean, 0x10000);
    return pairs;
  }

  // ------------------------------------------------------------ tests

  void test_corners() {
    reset(3);
    const auto pairs = corner_pairs();
    for (const auto& pair : pairs) submit(random_rest(pair.first, pair.second));
    drain();
    std::printf("%zu corner pairs\n", pairs.size());
    bench_.check(results_checked_ == pairs.size(), "%" PRIu64 " results for %zu corner pairs",
                 results_checked_, pairs.size());
  }

  void test_random() {
    reset(2);
    int saturated = 0;
    int zero = 0;
    for (int i = 0; i < kRandomPairs; ++i) {
      uint32_t mean = log_uniform(1);
      uint32_t ref = log_uniform(0);
      // Half of the pairs aim at a target inside 1..65534
      if (bench_.chance(50)) {
        const uint64_t g = std::min<uint64_t>(log_uniform(1, 16), 0xFFFE);
        const uint64_t limit = (kFull << 14) / g;
        if (mean > limit) mean = static_cast<uint32_t>(1 + bench_.random() % limit);
        const int64_t scaled = static_cast<int64_t>(uint64_t{mean} * g) +
                               static_cast<int64_t>(bench_.below(3)) - 1;
        ref = static_cast<uint32_t>(std::min<uint64_t>(kFull, (std::max<int64_t>(scaled, 0) +
                                                              0x3FFF) >> 14));
      }
      const uint32_t target = led::target_gain(mean, ref);
      saturated += target == 0xFFFF;
      zero += target == 0;
      submit(random_rest(mean, ref), bench_.chance(2) ? static_cast<int>(bench_.below(5)) : 0);
    }
    drain();
    std::printf("%d random pairs: %d saturated, %d zero\n", kRandomPairs, saturated, zero);
    bench_.check(results_checked_ == static_cast<uint64_t>(kRandomPairs), "%" PRIu64 " results",
                 results_checked_);
    bench_.check(saturated > 1000 && zero > 1000, "random pairs miss the clamp or zero");
  }

  // Every LED_SMOOTH with differences that are positive, negative, odd and halves
  void test_smooth() {
    reset(2);
    int count = 0;
    for (uint32_t smooth = 0; smooth < 8; ++smooth) {
      const int64_t half = smooth == 0 ? 1 : int64_t{1} << (smooth - 1);
      std::vector<int64_t> differences = {0, 1, -1, 2, -2, 3, -3, 65535, -65535, 12345, -12345};
      for (int64_t around : {half, 2 * half, 3 * half}) {
        for (int64_t delta = -1; delta <= 1; ++delta) {
          differences.push_back(around + delta);
          differences.push_back(-(around + delta));
        }
      }
      for (int i = 0; i < 20; ++i) {
        differences.push_back(static_cast<int64_t>(bench_.below(131071)) - 65535);
      }
      for (int64_t difference : differences) {
        // M = 2^14 makes the target equal to R
        const int64_t low = std::max<int64_t>(0, -difference);
        const int64_t high = std::min<int64_t>(0xFFFF, 0xFFFF - difference);
        if (low > high) continue;
        const int64_t gain = low + static_cast<int64_t>(bench_.below(high - low + 1));
        Operands ops;
        ops.mean = 0x4000;
        ops.ref = static_cast<uint32_t>(gain + difference);
        ops.gain = static_cast<uint32_t>(gain);
        ops.smooth = smooth;
        submit(ops);
        ++count;
      }
    }
    drain();
    bench_.check(results_checked_ == static_cast<uint64_t>(count), "%" PRIu64 " of %d results",
                 results_checked_, count);
  }

  // GAIN_MIN below, equal to and above GAIN_MAX, with targets on either side
  // of each bound and on it
  void test_clamp() {
    reset(2);
    int count = 0;
    const uint32_t bounds[][2] = {{0x3000, 0x5000}, {0x4000, 0x4000}, {0x5000, 0x3000},
                                  {0, 0},           {0xFFFF, 0xFFFF}, {0xFFFF, 0},
                                  {0, 0xFFFF},      {1, 0xFFFE}};
    for (const auto& bound : bounds) {
      const uint32_t gain_min = bound[0];
      const uint32_t gain_max = bound[1];
      std::vector<int64_t> targets = {0, 1, 0x4000, 0xFFFE, 0xFFFF};
      for (int64_t edge : {int64_t{gain_min}, int64_t{gain_max}}) {
        for (int64_t delta = -1; delta <= 1; ++delta) targets.push_back(edge + delta);
      }
      for (int64_t target : targets) {
        if (target < 0 || target > 0xFFFF) continue;
        for (uint32_t gain : {0u, 0x4000u, 0xFFFFu, gain_min, gain_max}) {
          for (uint32_t smooth : {0u, 3u, 7u}) {
            Operands ops;
            ops.mean = 0x4000;
            ops.ref = static_cast<uint32_t>(target);
            ops.gain = gain;
            ops.smooth = smooth;
            ops.gain_min = gain_min;
            ops.gain_max = gain_max;
            submit(ops);
            ++count;
          }
        }
      }
    }
    // A saturated target against the upper bound
    for (uint32_t gain_max : {0xFFFEu, 0xFFFFu}) {
      Operands ops;
      ops.mean = 1;
      ops.ref = 0xFFFFFFFFu;
      ops.gain_max = gain_max;
      submit(ops);
      ++count;
    }
    drain();
    bench_.check(results_checked_ == static_cast<uint64_t>(count), "%" PRIu64 " of %d results",
                 results_checked_, count);
  }

  // Done 96 edges after start, cancels at several points, back-to-back
  // starts and starts after a gap or a cancel
  void test_timing() {
    reset(2);
    Operands ops = random_rest(1000, 3000);

    // Back to back from the cycle after busy falls
    for (int i = 0; i < 20; ++i) submit(random_rest(log_uniform(1), log_uniform(0)));
    for (int gap : {1, 2, 7, 100}) submit(random_rest(log_uniform(1), log_uniform(0)), gap);
    drain();
    const uint64_t finished = results_checked_;
    bench_.check(finished == 24, "%" PRIu64 " of 24 results before the cancels", finished);

    // Cancel in the first cycle, mid-way, in the cycle before done and in the done cycle
    for (int64_t offset : {int64_t{1}, int64_t{2}, int64_t{17}, int64_t{48}, kDoneLag - 1,
                           kDoneLag}) {
      submit(ops);
      const int64_t start = start_edge_;
      while (edge_ < start + offset) cycle();
      cycle(false, Operands(), true);
      bench_.check(cancel_edge_ == start + offset, "cancel not placed at offset %" PRId64, offset);
      // Idle from the next cycle: a start there runs in full
      submit(random_rest(log_uniform(1), log_uniform(0)));
      bench_.check(start_edge_ == start + offset + 1, "start after cancel not placed");
      drain();
    }
    // Cancel held for several cycles, then a long idle time with cancel high
    submit(ops);
    for (int i = 0; i < 5; ++i) cycle();
    for (int i = 0; i < 200; ++i) cycle(false, Operands(), true);
    submit(ops, 3);
    drain();
    std::printf("%" PRIu64 " cancels\n", cancels_checked_);
    bench_.check(results_checked_ == finished + 7, "%" PRIu64 " results after the cancels",
                 results_checked_);
  }
};

}  // namespace

int main(int argc, char** argv) {
  EngineBench bench(argc, argv);
  return bench.run();
}
