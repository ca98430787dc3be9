// Unit testbench of kp_recover against recover_model.h. Each test builds a
// sample stream and a list of events, drives the engine as the channel would
// (live and delayed streams, trigger, first pile-up edge, end of the event)
// and checks every substitute and every cycle without one.
// +test=directed|random|back_to_back|reset picks the stimulus.
#include <algorithm>
#include <cmath>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vdut.h"
#include "kp_tb.h"
#include "recover_model.h"

#ifndef TB_EDGE_LAG
#define TB_EDGE_LAG 11
#endif
#ifndef TB_OUT_LAG
#define TB_OUT_LAG 74
#endif

namespace {

using recover::Event;
using recover::Outcome;
using recover::Settings;

constexpr int kEdgeLag = TB_EDGE_LAG;
constexpr int kOutLag = TB_OUT_LAG;
constexpr int kYBits = 21;
constexpr int64_t kYMax = (int64_t{1} << (kYBits - 1)) - 1;
constexpr int64_t kYMin = -(int64_t{1} << (kYBits - 1));
constexpr int64_t kLevelMax = (int64_t{1} << (kYBits - 1)) - 1;
constexpr int kAgeMax = 127;
constexpr int kMarginMax = (1 << 14) - 1;
constexpr int kCheckMargin = 4;
constexpr int64_t kCheckLimit = int64_t{kCheckMargin} << recover::kFracBits;
constexpr uint64_t kMaxCycles = 20000000;

struct Sample {
  int64_t y = 0;
  bool valid = true;
};

// A reset holds rst_n low over [first, last] in cycle numbers
struct Reset {
  int64_t first = 0;
  int64_t last = 0;
};

// An event with the label of the corner it was built for, and its outcome
struct Planned {
  Event event;
  std::string label;
  int expect = -1;  // 1 recovered, 0 not, -1 either
  Outcome outcome;
  int64_t killed_at = -1;  // first reset cycle inside the event, or -1
};

int64_t clamp_y(double value) {
  return std::max<int64_t>(kYMin, std::min<int64_t>(kYMax, std::llround(value)));
}

uint32_t fraction_of(double value) {
  return static_cast<uint32_t>(std::min(65535.0, std::max(0.0, std::round(value * 65536.0))));
}

class RecoverBench {
 public:
  RecoverBench(int argc, char** argv)
      : bench_(argc, argv, "kp_recover", kMaxCycles), dut_(*bench_.dut) {}

  int run() {
    return kp::run_tests(
        bench_,
        {
            {"directed", [this] { test_directed(); }},
            {"random", [this] { test_random(); }},
            {"back_to_back", [this] { test_back_to_back(); }},
            {"reset", [this] { test_reset(); }},
        },
        [this] {
          return ", " + std::to_string(recovered_) + " events recovered (" +
                 std::to_string(decay_recovered_) + " with the decay test), " +
                 std::to_string(refused_) + " refused (" + std::to_string(decay_refused_) +
                 " by the decay test alone), " + std::to_string(checked_) +
                 " substitutes checked";
        });
  }

 private:
  // Stimulus

  // Noise around zero, with a pulse now and then, so that tails run through
  // the level windows
  void fill_stream(int64_t length) {
    stream_.assign(static_cast<size_t>(length), Sample{});
    double level = 0.0;
    double decay = 0.97;
    for (int64_t k = 0; k < length; ++k) {
      if (bench_.chance(1)) {
        level = static_cast<double>(bench_.below(200000)) * (bench_.chance(10) ? -1.0 : 1.0);
        decay = 0.90 + 0.0009 * static_cast<double>(bench_.below(100));
      }
      level *= decay;
      const double noise = static_cast<double>(static_cast<int64_t>(bench_.below(385)) - 192);
      Sample& s = at(k);
      s.y = clamp_y(level + noise);
      if (bench_.chance(1) && bench_.chance(20)) s.y = bench_.chance(50) ? kYMax : kYMin;
      s.valid = !(bench_.chance(1) && bench_.chance(30));
      if (!s.valid) s.y = 0;
    }
  }

  Sample& at(int64_t k) { return stream_.at(static_cast<size_t>(k)); }

  Settings random_settings() {
    Settings s;
    s.enable = !bench_.chance(5);
    s.cut_back = static_cast<int>(bench_.below(16));
    s.fit_log2 = static_cast<int>(bench_.below(5));
    s.min = static_cast<int>(bench_.chance(20) ? bench_.below(1024) : bench_.below(64));
    s.margin = bench_.chance(10) ? kMarginMax : static_cast<int>(bench_.below(64));
    const double rate = 0.80 + 0.002 * static_cast<double>(bench_.below(100));
    const int h = ((1 << s.fit_log2) + 1) / 2;
    for (int j = 0; j < 3; ++j) s.f[j] = fraction_of(std::pow(rate, h + j));
    s.r3 = fraction_of(std::pow(rate, 3));
    if (bench_.chance(5)) {
      for (auto& f : s.f) f = static_cast<uint32_t>(bench_.below(65536));
      s.r3 = static_cast<uint32_t>(bench_.below(65536));
    }
    if (bench_.chance(3)) s.r3 = bench_.chance(50) ? 0u : 0xffffu;

    // Decay test, its margin placed by random_event
    s.check_margin = bench_.chance(33) ? 0 : 1;
    s.r32 = fraction_of(std::pow(rate, recover::kCheckDistance));
    if (bench_.chance(5)) s.r32 = static_cast<uint32_t>(bench_.below(65536));
    if (bench_.chance(3)) s.r32 = bench_.chance(50) ? 0u : 0xffffu;
    return s;
  }

  // A random event from index t: its edge somewhere from t, a peak before it,
  // and margins near the level and near its deviation from the decay, so that
  // both sides of each test are seen
  Planned random_event(int64_t t) {
    Planned plan;
    Event& e = plan.event;
    e.t = t;
    e.settings = random_settings();
    const int64_t span =
        1 + static_cast<int64_t>(bench_.chance(10) ? bench_.below(1024) : bench_.below(200));
    e.last = t + span - 1;
    e.has_edge = !bench_.chance(10);
    if (e.has_edge) {
      e.n = t + static_cast<int64_t>(bench_.below(static_cast<uint64_t>(span)));
      const uint64_t reach = e.settings.check_margin != 0 ? kAgeMax + 1 : 70;
      e.p = e.n - 1 - static_cast<int64_t>(bench_.below(reach));
      e.m = 0;
      // Place m around the level the engine will find
      const Outcome probe = evaluate(e);
      const int64_t bound = probe.level - (int64_t{e.settings.margin} << recover::kFracBits);
      const int64_t offset = static_cast<int64_t>(bench_.below(9)) - 4;
      e.m = bench_.chance(30) ? static_cast<int64_t>(bench_.below(kLevelMax + 1))
                              : std::max<int64_t>(0, std::min<int64_t>(kLevelMax, bound + offset));
      if (e.settings.check_margin != 0) {
        const Outcome checked = evaluate(e);
        const int64_t deviation = std::abs(checked.check_deviation) >> recover::kFracBits;
        const int64_t margin = deviation + static_cast<int64_t>(bench_.below(2));
        const int64_t placed = std::max<int64_t>(1, std::min<int64_t>(kMarginMax, margin));
        e.settings.check_margin = bench_.chance(10)
                                      ? 1 + static_cast<int>(bench_.below(kMarginMax))
                                      : static_cast<int>(placed);
      }
    }
    return plan;
  }

  // Model

  Outcome evaluate(const Event& e) const {
    const int64_t take = take_cycle(e);
    return recover::evaluate(e, [this, take](int64_t k, int64_t& y, bool& valid) {
      y = 0;
      valid = false;
      if (k < 0 || k >= static_cast<int64_t>(stream_.size())) return;
      y = stream_[static_cast<size_t>(k)].y;
      valid = stream_[static_cast<size_t>(k)].valid && !reset_between(k + 1, take);
    });
  }

  // A sample taken in cycle k + 1 is lost to a reset from that cycle until
  // the event's trigger
  bool reset_between(int64_t first, int64_t before) const {
    for (const Reset& r : resets_) {
      if (r.last >= first && r.first < before) return true;
    }
    return false;
  }

  static int64_t take_cycle(const Event& e) { return e.t; }
  static int64_t edge_cycle(const Event& e) { return e.n + 1 + kEdgeLag; }
  static int64_t stop_cycle(const Event& e) { return e.last + 1 + kOutLag; }

  // Runs the planned events over the stream and checks every cycle
  void run_plan() {
    std::map<int64_t, size_t> takes;
    std::map<int64_t, size_t> edges;
    std::map<int64_t, size_t> stops;
    std::vector<int64_t> expected_y(stream_.size() + kOutLag + 8, 0);
    std::vector<char> expected_valid(expected_y.size(), 0);

    for (size_t i = 0; i < plan_.size(); ++i) {
      Planned& p = plan_[i];
      const Event& e = p.event;
      p.outcome = evaluate(e);
      for (const Reset& r : resets_) {
        if (r.last >= take_cycle(e) && r.first <= stop_cycle(e) &&
            (p.killed_at < 0 || r.first < p.killed_at)) {
          p.killed_at = r.first;
        }
      }
      if (p.expect >= 0 && p.killed_at < 0) {
        bench_.check(p.outcome.recovered == (p.expect == 1), "plan: %s is %srecovered by the model",
                     p.label.c_str(), p.outcome.recovered ? "" : "not ");
      }
      // The channel loses an event at a reset, with its edge and its end
      const bool lost_edge = p.killed_at >= 0 && edge_cycle(e) >= p.killed_at;
      const bool lost_stop = p.killed_at >= 0 && stop_cycle(e) >= p.killed_at;
      takes[take_cycle(e)] = i;
      if (e.has_edge && !lost_edge) edges[edge_cycle(e)] = i;
      if (!lost_stop) stops[stop_cycle(e)] = i;
      if (p.outcome.recovered) {
        for (size_t j = 0; j < p.outcome.z.size(); ++j) {
          const int64_t k = p.outcome.cut + static_cast<int64_t>(j);
          const int64_t cycle = k + 1 + kOutLag;
          if (p.killed_at >= 0 && cycle >= p.killed_at) break;
          expected_y[static_cast<size_t>(k)] = p.outcome.z[j];
          expected_valid[static_cast<size_t>(k)] = 1;
        }
        if (p.killed_at < 0) ++recovered_;
        if (p.killed_at < 0 && e.settings.check_margin != 0) ++decay_recovered_;
      } else if (e.has_edge && p.killed_at < 0) {
        ++refused_;
        if (p.outcome.decay_refused) ++decay_refused_;
      }
    }

    const int64_t cycles = static_cast<int64_t>(stream_.size()) + kOutLag + 4;
    int64_t last_reset = -1;
    for (int64_t cycle = 0; cycle < cycles; ++cycle) {
      bool in_reset = cycle < 2;
      for (const Reset& r : resets_) in_reset = in_reset || (cycle >= r.first && cycle <= r.last);
      dut_.rst_n = !in_reset;
      if (in_reset) last_reset = cycle;

      const int64_t index = cycle - 1;
      const bool in_stream = index >= 0 && index < static_cast<int64_t>(stream_.size());
      dut_.s_y = static_cast<uint32_t>(in_stream ? stream_[static_cast<size_t>(index)].y : 0) &
                 ((1u << kYBits) - 1);
      dut_.s_valid = in_stream && stream_[static_cast<size_t>(index)].valid;

      // The delay line gives index k in cycle k + 1 + OUT_LAG. It keeps its
      // words over a reset but marks every index taken at or before one as not
      // valid.
      const int64_t line_index = cycle - 1 - kOutLag;
      const bool in_line = line_index >= 0 && line_index < static_cast<int64_t>(stream_.size());
      dut_.s_line_y =
          static_cast<uint32_t>(in_line ? stream_[static_cast<size_t>(line_index)].y : 0) &
          ((1u << kYBits) - 1);
      dut_.s_line_valid = in_line && stream_[static_cast<size_t>(line_index)].valid &&
                          line_index + 1 > last_reset;

      dut_.take = 0;
      auto take = takes.find(cycle);
      if (take != takes.end()) {
        const Settings& s = plan_[take->second].event.settings;
        dut_.take = 1;
        dut_.cfg_enable = s.enable;
        dut_.cfg_cut_back = static_cast<uint32_t>(s.cut_back);
        dut_.cfg_fit_log2 = static_cast<uint32_t>(s.fit_log2);
        dut_.cfg_min = static_cast<uint32_t>(s.min);
        dut_.cfg_margin = static_cast<uint32_t>(s.margin);
        dut_.cfg_f0 = s.f[0];
        dut_.cfg_f1 = s.f[1];
        dut_.cfg_f2 = s.f[2];
        dut_.cfg_r3 = s.r3;
        dut_.cfg_check_margin = static_cast<uint32_t>(s.check_margin);
        dut_.cfg_r32 = s.r32;
      } else {
        // Settings outside the trigger must not matter
        dut_.cfg_enable = bench_.random() & 1;
        dut_.cfg_cut_back = static_cast<uint32_t>(bench_.below(16));
        dut_.cfg_fit_log2 = static_cast<uint32_t>(bench_.below(5));
        dut_.cfg_f0 = static_cast<uint32_t>(bench_.below(65536));
        dut_.cfg_r3 = static_cast<uint32_t>(bench_.below(65536));
        dut_.cfg_check_margin = static_cast<uint32_t>(bench_.below(kMarginMax + 1));
        dut_.cfg_r32 = static_cast<uint32_t>(bench_.below(65536));
      }

      dut_.edge_valid = 0;
      dut_.edge_offset = static_cast<uint32_t>(bench_.below(4096));
      dut_.edge_peak_age = static_cast<uint32_t>(bench_.below(kAgeMax + 1));
      dut_.edge_level = static_cast<uint32_t>(bench_.below(kLevelMax + 1));
      auto edge = edges.find(cycle);
      if (edge != edges.end()) {
        const Event& e = plan_[edge->second].event;
        dut_.edge_valid = 1;
        dut_.edge_offset = static_cast<uint32_t>(e.n - e.t);
        dut_.edge_peak_age = static_cast<uint32_t>(std::min<int64_t>(kAgeMax, e.n - e.p));
        dut_.edge_level = static_cast<uint32_t>(e.m);
      }
      dut_.stop = stops.count(cycle) != 0;

      bench_.settle();
      const int64_t out_index = cycle - 1 - kOutLag;
      if (in_reset) {
        bench_.tick();
        continue;
      }
      const bool want = out_index >= 0 &&
                        out_index < static_cast<int64_t>(expected_valid.size()) &&
                        expected_valid[static_cast<size_t>(out_index)];
      bench_.check(dut_.sub_valid == want, "sub_valid %u for index %lld, expected %u",
                   dut_.sub_valid, static_cast<long long>(out_index), want);
      if (want && dut_.sub_valid) {
        const int64_t seen = sign_extend(dut_.sub_y);
        const int64_t wanted = expected_y[static_cast<size_t>(out_index)];
        bench_.check(seen == wanted, "substitute of index %lld is %lld, expected %lld",
                     static_cast<long long>(out_index), static_cast<long long>(seen),
                     static_cast<long long>(wanted));
        ++checked_;
      }
      bench_.tick();
    }
  }

  static int64_t sign_extend(uint32_t value) {
    const uint32_t sign = 1u << (kYBits - 1);
    value &= (sign << 1) - 1;
    return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
  }

  // Events one after the other, each trigger after the previous event's stop
  int64_t next_start(int64_t gap) const {
    if (plan_.empty()) return 64;
    return stop_cycle(plan_.back().event) + 1 + gap;
  }

  Planned& add(Planned p, const std::string& label, int expect) {
    p.label = label;
    p.expect = expect;
    plan_.push_back(p);
    return plan_.back();
  }

  // A plain recoverable event at t: tail of 5000 LSB decaying by 0.95 from
  // t, cut at t + cut_at, peak long before the window
  Planned plain(int64_t t, int cut_back, int fit_log2, int cut_at = 40) {
    Planned p;
    Event& e = p.event;
    e.t = t;
    e.settings.enable = true;
    e.settings.cut_back = cut_back;
    e.settings.fit_log2 = fit_log2;
    e.settings.min = 10;
    e.settings.margin = 20;
    const double rate = 0.95;
    const int h = ((1 << fit_log2) + 1) / 2;
    for (int j = 0; j < 3; ++j) e.settings.f[j] = fraction_of(std::pow(rate, h + j));
    e.settings.r3 = fraction_of(std::pow(rate, 3));
    e.n = t + cut_at + cut_back;
    e.has_edge = true;
    e.p = t + 2;
    e.last = t + 199;
    for (int64_t k = std::max(t - 64, written_); k <= e.last; ++k) {
      const double age = static_cast<double>(k - t - 2);
      const double value = k < t + 2 ? 320000.0 : 320000.0 * std::pow(rate, age);
      at(k).y = clamp_y(value);
      at(k).valid = true;
    }
    // The second pulse
    for (int64_t k = e.n; k <= e.last; ++k) {
      at(k).y = clamp_y(static_cast<double>(at(k).y) + 200000.0 * std::pow(0.97, k - e.n));
    }
    written_ = e.last + 1;
    const Outcome o = evaluate(e);
    e.m = std::max<int64_t>(0, o.level - 5);
    return p;
  }

  // A plain event cut at t + 80, so that the check window lies after the peak,
  // with the decay test on at 4 LSB and R32 of the tail's own decay
  Planned checked_plain(int64_t t, int cut_back, int fit_log2) {
    Planned p = plain(t, cut_back, fit_log2, 80);
    p.event.settings.check_margin = kCheckMargin;
    p.event.settings.r32 = fraction_of(std::pow(0.95, recover::kCheckDistance));
    return p;
  }

  // Windows of an event, by their first index
  static int64_t window_length(const Event& e) { return int64_t{1} << e.settings.fit_log2; }
  static int64_t level_first(const Event& e) {
    return e.n - e.settings.cut_back - window_length(e);
  }
  static int64_t check_first(const Event& e) {
    return level_first(e) - recover::kCheckDistance;
  }

  // K * R32 / 2^16 rounded down, from the stream as it stands
  int64_t decayed_check(const Event& e) {
    int64_t sum = 0;
    for (int64_t k = check_first(e); k < check_first(e) + window_length(e); ++k) sum += at(k).y;
    const int64_t check = recover::floor_div(sum, window_length(e));
    return recover::floor_div(check * static_cast<int64_t>(e.settings.r32), recover::kFractionOne);
  }

  // Every sample of a window at value, and remainder added to its last, so
  // that the window's mean rounds down to value
  void fill_window(int64_t first, int64_t length, int64_t value, int64_t remainder) {
    for (int64_t k = first; k < first + length; ++k) at(k).y = value;
    at(first + length - 1).y += remainder;
  }

  // The level A of the event at value, with m just below it
  void set_level(Planned& p, int64_t value, int64_t remainder = 0) {
    fill_window(level_first(p.event), window_length(p.event), value, remainder);
    p.event.m = std::max<int64_t>(0, value - 5);
  }

  void set_check_level(Planned& p, int64_t value, int64_t remainder = 0) {
    fill_window(check_first(p.event), window_length(p.event), value, remainder);
  }

  // Tests

  void test_directed() {
    fill_stream(60000);
    int64_t t = 200;
    auto step = [&] { t = next_start(static_cast<int64_t>(bench_.below(50))); };

    add(plain(t, 0, 0), "L 1, cut back 0", 1);
    step();
    add(plain(t, 15, 4), "L 16, cut back 15", 1);
    step();
    add(plain(t, 0, 4), "L 16, cut back 0", 1);
    step();
    add(plain(t, 15, 0), "L 1, cut back 15", 1);
    step();
    for (int fit = 1; fit <= 3; ++fit) {
      add(plain(t, 7, fit), "L 2 to 8", 1);
      step();
    }

    // Negative level, with m at 0
    {
      Planned p = plain(t, 3, 2);
      for (int64_t k = p.event.t; k <= p.event.last; ++k) at(k).y = -at(k).y;
      p.event.m = 0;
      add(p, "negative level", 1);
      step();
    }
    // The most negative and most positive levels, with the largest fractions
    for (int sign = 0; sign < 2; ++sign) {
      Planned p = plain(t, 0, 4);
      for (int64_t k = p.event.t - 32; k <= p.event.last; ++k) at(k).y = sign ? kYMax : kYMin;
      for (auto& f : p.event.settings.f) f = 0xffff;
      p.event.settings.r3 = 0xffff;
      p.event.m = sign ? kLevelMax : 0;
      p.event.settings.margin = 0;
      add(p, sign ? "largest level, fractions 0xffff" : "lowest level, fractions 0xffff", 1);
      step();
    }
    // Fractions of 0
    {
      Planned p = plain(t, 5, 3);
      for (auto& f : p.event.settings.f) f = 0;
      p.event.settings.r3 = 0;
      add(p, "fractions 0", 1);
      step();
    }
    // R3 of 0 after nonzero first products, and R3 of 0xffff
    {
      Planned p = plain(t, 5, 1);
      p.event.settings.r3 = 0;
      add(p, "R3 0", 1);
      step();
      Planned q = plain(t, 5, 1);
      q.event.settings.r3 = 0xffff;
      add(q, "R3 0xffff", 1);
      step();
    }

    // The peak against the start of the level window
    for (int fit = 0; fit <= 4; fit += 4) {
      for (int cut_back = 0; cut_back <= 15; cut_back += 15) {
        const int reach = cut_back + (1 << fit);
        Planned p = plain(t, cut_back, fit);
        p.event.p = p.event.n - reach;
        add(p, "peak at c - L", 0);
        step();
        Planned q = plain(t, cut_back, fit);
        q.event.p = q.event.n - reach - 1;
        add(q, "peak at c - L - 1", 1);
        step();
      }
    }
    // Peak ages at and past the saturation of the input
    {
      Planned p = plain(t, 2, 2);
      p.event.p = p.event.n - 200;
      add(p, "peak long before", 1);
      step();
    }

    // RECOVER_MIN against the cut
    {
      Planned p = plain(t, 4, 2);
      p.event.settings.min = static_cast<int>(p.event.n - p.event.settings.cut_back - p.event.t);
      add(p, "cut at t + RECOVER_MIN", 1);
      step();
      Planned q = plain(t, 4, 2);
      q.event.settings.min = p.event.settings.min + 1;
      add(q, "cut at t + RECOVER_MIN - 1", 0);
      step();
    }
    // Largest RECOVER_MIN, with the edge at the end of a 1023-sample gate
    {
      auto long_gate = [&](int cut_back, int fit_log2, int min, int edge_at) {
        Planned p = plain(t, cut_back, fit_log2);
        p.event.settings.min = min;
        p.event.n = p.event.t + edge_at;
        p.event.last = p.event.t + 1023;
        p.event.m = kLevelMax;
        for (int64_t k = p.event.n - 31; k < p.event.n; ++k) at(k).valid = true;
        written_ = p.event.last + 1;
        return p;
      };
      add(long_gate(15, 4, 1023 - 15, 1023), "RECOVER_MIN 1008, edge at t + 1023", 1);
      step();
      add(long_gate(0, 0, 1023, 1022), "RECOVER_MIN 1023, cut at t + 1022", 0);
      step();
    }
    // A cut at the trigger itself, with RECOVER_MIN 0
    {
      Planned p = plain(t, 3, 1);
      p.event.settings.min = 0;
      p.event.n = p.event.t + 3;
      p.event.p = p.event.t - 30;
      p.event.m = kLevelMax;
      add(p, "cut at t", 1);
      step();
    }

    // Invalid samples inside and just outside the level window
    for (int where = 0; where < 4; ++where) {
      Planned p = plain(t, 6, 3);
      const int64_t c = p.event.n - p.event.settings.cut_back;
      const int64_t k = where == 0 ? c - 8 : where == 1 ? c - 1 : where == 2 ? c - 9 : c;
      at(k).valid = false;
      at(k).y = 0;
      p.event.m = kLevelMax;
      const bool inside = where < 2;
      add(p, inside ? "gap in the level window" : "gap next to the level window", inside ? 0 : 1);
      step();
    }

    // The margin test on both sides of its limit
    for (int side = 0; side < 2; ++side) {
      Planned p = plain(t, 2, 2);
      const Outcome o = evaluate(p.event);
      p.event.settings.margin = 7;
      p.event.m = o.level - (7 << recover::kFracBits) - side;
      add(p, side ? "level one above the margin" : "level at the margin", side ? 0 : 1);
      step();
    }
    {
      Planned p = plain(t, 2, 2);
      p.event.settings.margin = kMarginMax;
      p.event.m = 0;
      add(p, "largest margin", 1);
      step();
    }

    // Disabled, no edge, and a one-sample substitution
    {
      Planned p = plain(t, 2, 2);
      p.event.settings.enable = false;
      add(p, "RECOVER clear", 0);
      step();
      Planned q = plain(t, 2, 2);
      q.event.has_edge = false;
      add(q, "no edge", -1);
      step();
      Planned r = plain(t, 0, 2);
      r.event.last = r.event.n;
      add(r, "cut at the last index", 1);
      step();
    }

    add_decay_cases(step, t);
    run_plan();
  }

  // The decay test at its limits, every case once with the test on and once
  // with CHECK_MARGIN 0, where it must be recovered
  void add_decay_cases(const std::function<void()>& step, int64_t& t) {
    struct Case {
      std::string label;
      int expect;
      std::function<Planned(int64_t)> build;
    };
    std::vector<Case> cases;

    // Clean tails and the peak against the start of the check window
    for (int fit = 0; fit <= 4; fit += 4) {
      for (int cut_back = 0; cut_back <= 15; cut_back += 15) {
        const std::string corner =
            ", L " + std::to_string(1 << fit) + ", cut back " + std::to_string(cut_back);
        const int reach = cut_back + (1 << fit) + recover::kCheckDistance;
        cases.push_back({"clean tail" + corner, 1, [this, cut_back, fit](int64_t at_t) {
                           return checked_plain(at_t, cut_back, fit);
                         }});
        cases.push_back({"peak at c - L - 32" + corner, 0,
                         [this, cut_back, fit, reach](int64_t at_t) {
                           Planned p = checked_plain(at_t, cut_back, fit);
                           p.event.p = p.event.n - reach;
                           return p;
                         }});
        cases.push_back({"peak at c - L - 33" + corner, 1,
                         [this, cut_back, fit, reach](int64_t at_t) {
                           Planned p = checked_plain(at_t, cut_back, fit);
                           p.event.p = p.event.n - reach - 1;
                           return p;
                         }});
      }
    }
    for (int age : {127, 128, 300}) {
      cases.push_back({"peak age " + std::to_string(age), 1, [this, age](int64_t at_t) {
                         Planned p = checked_plain(at_t, 15, 4);
                         p.event.p = p.event.n - age;
                         return p;
                       }});
    }

    // The margin on both sides of the decayed check level. A remainder of
    // L - 1 in the level window leaves a rounded mean one step off.
    for (int fit = 0; fit <= 4; fit += 4) {
      const std::string corner = ", L " + std::to_string(1 << fit);
      const int64_t rest = (int64_t{1} << fit) - 1;
      struct Edge {
        const char* label;
        int64_t offset;
        int64_t remainder;
        int expect;
      };
      const Edge edges[] = {
          {"level at + margin", kCheckLimit, rest, 1},
          {"level one above + margin", kCheckLimit + 1, 0, 0},
          {"level at - margin", -kCheckLimit, 0, 1},
          {"level one below - margin", -kCheckLimit - 1, rest, 0},
      };
      for (const Edge& edge : edges) {
        cases.push_back({std::string(edge.label) + corner, edge.expect,
                         [this, fit, edge](int64_t at_t) {
                           Planned p = checked_plain(at_t, 9, fit);
                           set_level(p, decayed_check(p.event) + edge.offset, edge.remainder);
                           return p;
                         }});
        // A negative check level, its sum a remainder above a multiple of L so
        // that its rounding counts
        cases.push_back({std::string(edge.label) + ", negative K" + corner, edge.expect,
                         [this, fit, rest, edge](int64_t at_t) {
                           Planned p = checked_plain(at_t, 9, fit);
                           set_check_level(p, -40005, rest);
                           set_level(p, decayed_check(p.event) + edge.offset, edge.remainder);
                           return p;
                         }});
        cases.push_back({std::string(edge.label) + ", negative K, R32 0xffff" + corner,
                         edge.expect, [this, fit, rest, edge](int64_t at_t) {
                           Planned p = checked_plain(at_t, 9, fit);
                           p.event.settings.r32 = 0xffff;
                           set_check_level(p, -40005, rest);
                           set_level(p, decayed_check(p.event) + edge.offset, edge.remainder);
                           return p;
                         }});
      }
    }
    cases.push_back({"margin 1, level at + margin", 1, [this](int64_t at_t) {
                       Planned p = checked_plain(at_t, 3, 2);
                       p.event.settings.check_margin = 1;
                       set_level(p, decayed_check(p.event) + (1 << recover::kFracBits));
                       return p;
                     }});
    cases.push_back({"margin 1, level one above + margin", 0, [this](int64_t at_t) {
                       Planned p = checked_plain(at_t, 3, 2);
                       p.event.settings.check_margin = 1;
                       set_level(p, decayed_check(p.event) + (1 << recover::kFracBits) + 1);
                       return p;
                     }});
    for (int above = 0; above < 2; ++above) {
      cases.push_back({above ? "largest margin, R32 0, level one above + margin"
                             : "largest margin, R32 0, level at + margin",
                       1 - above, [this, above](int64_t at_t) {
                         Planned p = checked_plain(at_t, 3, 2);
                         p.event.settings.check_margin = kMarginMax;
                         p.event.settings.r32 = 0;
                         set_level(p, (int64_t{kMarginMax} << recover::kFracBits) + above);
                         return p;
                       }});
    }

    // R32 at both ends, with the largest and lowest check levels
    cases.push_back({"R32 0, level at + margin", 1, [this](int64_t at_t) {
                       Planned p = checked_plain(at_t, 5, 3);
                       p.event.settings.r32 = 0;
                       set_level(p, kCheckLimit, 7);
                       return p;
                     }});
    cases.push_back({"R32 0, level one below - margin", 0, [this](int64_t at_t) {
                       Planned p = checked_plain(at_t, 5, 3);
                       p.event.settings.r32 = 0;
                       set_level(p, -kCheckLimit - 1, 7);
                       return p;
                     }});
    for (int sign = 0; sign < 2; ++sign) {
      const int64_t extreme = sign ? kYMax : kYMin;
      const std::string name = sign ? "largest K, R32 0xffff" : "lowest K, R32 0xffff";
      cases.push_back({name + ", level at the extreme", 1, [this, extreme](int64_t at_t) {
                         Planned p = checked_plain(at_t, 0, 4);
                         p.event.settings.r32 = 0xffff;
                         set_check_level(p, extreme);
                         set_level(p, extreme);
                         return p;
                       }});
      cases.push_back({name + ", level just outside", 0, [this, extreme, sign](int64_t at_t) {
                         Planned p = checked_plain(at_t, 0, 4);
                         p.event.settings.r32 = 0xffff;
                         set_check_level(p, extreme);
                         const int64_t outside = sign ? -kCheckLimit - 1 : kCheckLimit + 1;
                         set_level(p, decayed_check(p.event) + outside);
                         return p;
                       }});
    }

    // Gaps at the ends of the check window and next to it, the sample kept
    for (int fit = 1; fit <= 4; fit += 3) {
      const std::string corner = ", L " + std::to_string(1 << fit);
      for (int where = 0; where < 4; ++where) {
        const bool inside = where < 2;
        const char* names[] = {"gap at the first index of the check window",
                               "gap at the last index of the check window",
                               "gap just before the check window",
                               "gap just after the check window"};
        cases.push_back({names[where] + corner, inside ? 0 : 1, [this, fit, where](int64_t at_t) {
                           Planned p = checked_plain(at_t, 6, fit);
                           const int64_t first = check_first(p.event);
                           const int64_t last = first + window_length(p.event) - 1;
                           const int64_t k = where == 0   ? first
                                             : where == 1 ? last
                                             : where == 2 ? first - 1
                                                          : last + 1;
                           at(k).valid = false;
                           return p;
                         }});
      }
    }

    // The check window before the trigger, on the flat top of the pulse
    cases.push_back({"check window before the trigger", 1, [this](int64_t at_t) {
                       Planned p = checked_plain(at_t + 64, 3, 4);
                       Event& e = p.event;
                       e.settings.min = 0;
                       e.settings.r32 = 0xffff;
                       e.n = e.t + 3 + e.settings.cut_back;
                       e.p = e.t - 80;
                       e.m = kLevelMax;
                       return p;
                     }});

    // The first case starts clear of the samples the last event wrote
    t = std::max(t, written_ + 64);
    for (int off = 0; off < 2; ++off) {
      for (const Case& c : cases) {
        Planned p = c.build(t);
        if (off) p.event.settings.check_margin = 0;
        add(p, off ? c.label + ", check off" : c.label, off ? 1 : c.expect);
        step();
      }
    }
  }

  void test_random() {
    fill_stream(400000);
    int64_t t = 200;
    while (true) {
      Planned p = random_event(t);
      if (stop_cycle(p.event) + 10 >= static_cast<int64_t>(stream_.size())) break;
      add(p, "random", -1);
      t = next_start(static_cast<int64_t>(bench_.chance(30) ? 0 : bench_.below(80)));
    }
    run_plan();
    bench_.check(recovered_ > 200 && refused_ > 100, "too few of each outcome");
    bench_.check(decay_recovered_ > 50 && decay_refused_ > 50,
                 "too few of each outcome of the decay test");
  }

  // Each event's trigger in the cycle after the previous one's stop, with
  // edges as late and as early as the span allows
  void test_back_to_back() {
    fill_stream(200000);
    int64_t t = 200;
    while (true) {
      if (t + 200 > static_cast<int64_t>(stream_.size())) break;
      Planned p = bench_.chance(50) ? plain(t, static_cast<int>(bench_.below(16)),
                                             static_cast<int>(bench_.below(5)))
                                    : random_event(t);
      if (stop_cycle(p.event) + 10 >= static_cast<int64_t>(stream_.size())) break;
      if (p.event.has_edge && bench_.chance(30)) p.event.n = p.event.last;
      if (bench_.chance(20)) p.event.last = std::max(p.event.last, p.event.n);
      add(p, "back to back", -1);
      t = next_start(0);
    }
    run_plan();
    bench_.check(recovered_ > 100, "too few events recovered");
  }

  // Resets in the middle of the level sum, the wait and the substitution,
  // and the events after them
  void test_reset() {
    fill_stream(120000);
    int64_t t = 200;
    int phase = 0;
    bool after_reset = false;
    while (true) {
      if (t + 200 > static_cast<int64_t>(stream_.size())) break;
      const int cut_back = static_cast<int>(bench_.below(16));
      const int fit_log2 = static_cast<int>(bench_.below(5));
      const bool check = bench_.chance(50);
      Planned p = check ? checked_plain(t, cut_back, fit_log2) : plain(t, cut_back, fit_log2);
      if (stop_cycle(p.event) + 200 >= static_cast<int64_t>(stream_.size())) break;
      if (after_reset && bench_.chance(50)) {
        // Cut at the trigger, so that the level and check windows start
        // before it
        p.event.settings.min = 0;
        p.event.n = p.event.t + p.event.settings.cut_back;
        p.event.p = p.event.t - (check ? 64 : 40);
        p.event.m = kLevelMax;
        // The widest margin passes any decay, so only the check window's
        // samples from before the reset can refuse the event
        if (check) p.event.settings.check_margin = kMarginMax;
      }
      after_reset = false;
      add(p, "around a reset", -1);
      const Event& e = p.event;
      const int64_t c = e.n - e.settings.cut_back;
      int64_t when = -1;
      switch (phase % 5) {
        case 0: when = edge_cycle(e) + 2; break;    // during the level sum
        case 1: when = c + kOutLag - 5; break;      // level known, before the first issue
        case 2: when = c + 1 + kOutLag + 1; break;  // first products in flight
        case 3: when = c + 1 + kOutLag + 40; break; // during the substitution
        default: break;                             // none
      }
      ++phase;
      if (when < 0) {
        t = next_start(static_cast<int64_t>(bench_.below(40)));
        continue;
      }
      // The next trigger soon after the reset, so that its level window may
      // reach samples taken before it
      const int64_t length = 1 + static_cast<int64_t>(bench_.below(4));
      resets_.push_back({when, when + length - 1});
      t = when + length + static_cast<int64_t>(bench_.below(20));
      after_reset = true;
    }
    run_plan();
    bench_.check(resets_.size() > 20 && refused_ > 5, "only %zu resets and %d refused events",
                 resets_.size(), refused_);
  }

  kp::Bench<Vdut> bench_;
  Vdut& dut_;
  std::vector<Sample> stream_;
  std::vector<Planned> plan_;
  std::vector<Reset> resets_;
  int64_t written_ = 0;
  int recovered_ = 0;
  int refused_ = 0;
  int decay_recovered_ = 0;
  int decay_refused_ = 0;
  int checked_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  RecoverBench bench(argc, argv);
  return bench.run();
}
