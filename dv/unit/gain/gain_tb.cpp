// kp_gain against a C++ reference of the scaled features, the multiplier's
// order and the close lag, with scaling on and off
#include <algorithm>
#include <array>
#include <iterator>

#include "Vdut.h"
#include "kp_tb.h"

namespace {

constexpr int kSlots = 2;
constexpr int kNumFeat = 12;
constexpr int kFeatW = 32;
constexpr int kSlotFeatW = kNumFeat * kFeatW;
constexpr int kFeatBusW = kSlots * kSlotFeatW;

// The specification's scale lag S, and the cycles from a raw final bit to its
// scaled one while the multiplier is free: pick, three product stages, shift
// and saturate
constexpr int kLag = 14;
constexpr int kLatency = 5;

enum Feature { TOTAL, SHORT, TAIL1, TAIL2, TAIL3, PEAK, RISE, TOT, FIT_A, FIT_B, FIT_ENERGY, FIT_RESIDUAL };
constexpr unsigned kScaled = 0x33fu;
constexpr uint16_t kGainOne = 0x4000;
constexpr int64_t kNever = INT64_MAX / 4;

// Timing of the integrators and the fit as the slots see it: the features of
// the last gate sample show from step `last`, which lies at least 3 steps after
// the take, the close comes 4 steps after that, the rise 4 steps after the
// peak, and the fit's A, B and energy at least 19 steps before `last` (its
// close offset is 24 samples past the window). The next take can come 2
// steps before `last`, when its walk starts on the very next sample.
constexpr int kFirstGate = 3;
constexpr int kCloseAfterLast = 4;
constexpr int kRiseAfterPeak = 4;
constexpr int kFirstFit = 8;
constexpr int kFitBeforeLast = 19;
constexpr int kResidualAfterFit = 12;
constexpr int kNextTakeBeforeLast = 2;

constexpr int32_t kCornerFeature[] = {0,         1,         -1,       INT32_MAX, INT32_MIN,
                                      INT32_MAX - 1, 0x20000000, -0x20000000, 0x4000, -0x4001,
                                      0x1fffffff, -0x3fff};
constexpr int32_t kCornerPeak[] = {0, 1, 0xfffff, 0x80000, 0x40000, 0x3ffff, 0x100000, -1, -0x100000};
constexpr uint16_t kCornerGain[] = {0, 1, 0x3fff, 0x4000, 0x4001, 0x7fff, 0x8000, 0xffff, 0x2000};

bool is_scaled(int feature) { return ((kScaled >> feature) & 1u) != 0; }

// floor(F * G / 2^14), saturated to the feature's range
uint32_t reference(uint32_t raw, uint16_t gain, int feature) {
  const int64_t product = static_cast<int64_t>(static_cast<int32_t>(raw)) * gain;
  int64_t quotient = product / 16384;
  if (product % 16384 != 0 && product < 0) --quotient;
  const int width = feature == PEAK ? 21 : 32;
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  quotient = std::min(std::max(quotient, low), high);
  return static_cast<uint32_t>(quotient);
}

struct Event {
  int slot = 0;
  bool scale = false;
  int64_t take = 0;
  int64_t last = 0;
  int64_t close = 0;
  int64_t release = kNever;
  uint16_t gain = kGainOne;
  std::array<int64_t, kNumFeat> final_at{};
  std::array<uint32_t, kNumFeat> value{};
  std::array<int64_t, kNumFeat> scaled_at{};
  std::array<bool, kNumFeat> issued{};
  bool closed = false;

  int64_t close_out() const { return scale ? close + kLag : close; }
};

// How the events of a phase look
struct Shape {
  unsigned take_percent = 30;
  unsigned worst_percent = 0;
  unsigned fit_percent = 40;
  unsigned release_max = 20;
};

class Run {
 public:
  Run(kp::Bench<Vdut>& bench) : bench_(bench), dut_(*bench.dut) {}

  void reset(int steps) {
    dut_.rst_n = 0;
    scale_ = false;
    for (int i = 0; i < steps; ++i) {
      drive_idle();
      bench_.tick();
      ++step_;
    }
    dut_.rst_n = 1;
    for (auto& slot : slots_) slot = nullptr;
    events_.clear();
    next_take_ = step_;
    last_release_ = -1;
  }

  // Runs events of one shape until `count` have been taken, then lets every
  // slot close and free
  void phase(bool scale, const Shape& shape, int count) {
    set_scale(scale);
    int taken = 0;
    while (taken < count) {
      if (bench_.chance(shape.take_percent) && plan_take(shape, false)) ++taken;
      step();
    }
    drain();
  }

  // Two events on both slots back to back, each with every amplitude feature
  // final in one step: the deepest queue the multiplier can see
  void worst_pair(bool first_fit) {
    set_scale(true);
    Shape shape;
    shape.fit_percent = first_fit ? 100 : 0;
    shape.worst_percent = 100;
    plan_take(shape, true);
    while (step_ < next_take_) step();
    shape.fit_percent = 0;
    plan_take(shape, true);
    drain();
  }

  // A close of an unscaled event still on its way through the lag must not
  // come out when SCALE is set right after the slot is freed
  void scale_after_release() {
    set_scale(false);
    Shape shape;
    shape.release_max = 1;
    plan_take(shape, true);
    Event& event = *events_.back();
    while (step_ <= event.release) step();
    set_scale(true);
    for (int i = 0; i < kLag + 4; ++i) step();
  }

  // A reset in the middle of traffic, then traffic from the first step after it
  void reset_in_traffic(const Shape& shape) {
    set_scale(bench_.chance(50));
    const int64_t until = step_ + 20 + static_cast<int64_t>(bench_.below(200));
    while (step_ < until) {
      if (bench_.chance(shape.take_percent)) plan_take(shape, false);
      step();
    }
    reset(1 + static_cast<int>(bench_.below(3)));
    set_scale(bench_.chance(50));
    plan_take(shape, false);
    for (int i = 0; i < 100; ++i) {
      if (bench_.chance(shape.take_percent)) plan_take(shape, false);
      step();
    }
    drain();
  }

  void report() const {
    std::printf("events %d (%d scaled), scaled values checked %d, both slots queued in %d steps\n",
                events_taken_, scaled_events_, values_checked_, both_queued_);
    std::printf("latest scaled final: %" PRId64 " steps after the raw close (lag %d)\n", latest_,
                kLag);
  }

  int events_taken() const { return events_taken_; }
  int values_checked() const { return values_checked_; }
  int both_queued() const { return both_queued_; }
  int64_t latest() const { return latest_; }

 private:
  // SCALE may change once no slot was held in the step before
  void set_scale(bool scale) {
    while (step_ <= last_release_ + 1) step();
    for (const auto* slot : slots_) {
      bench_.check(slot == nullptr, "testbench changed SCALE with a slot held");
    }
    scale_ = scale;
  }

  // Lets every held event finish
  void drain() {
    while (slots_[0] != nullptr || slots_[1] != nullptr) step();
    for (int i = 0; i < kLag + 4; ++i) step();
  }

  int32_t feature_value(int feature) {
    if (feature == PEAK) {
      if (bench_.chance(20)) return kCornerPeak[bench_.below(std::size(kCornerPeak))];
      if (bench_.chance(10)) return static_cast<int32_t>(bench_.random());
      return static_cast<int32_t>(bench_.below(1u << 20));
    }
    if (bench_.chance(20)) return kCornerFeature[bench_.below(std::size(kCornerFeature))];
    if (bench_.chance(40)) return static_cast<int32_t>(bench_.random());
    return static_cast<int32_t>(bench_.below(1u << 24)) - (1 << 21);
  }

  uint16_t gain_value() {
    if (bench_.chance(30)) return kCornerGain[bench_.below(std::size(kCornerGain))];
    return static_cast<uint16_t>(bench_.random());
  }

  // Plans a take in the current step, or as soon as the integrators allow
  bool plan_take(const Shape& shape, bool force) {
    int slot = slots_[0] == nullptr ? 0 : 1;
    if (slots_[slot] != nullptr) {
      if (!force) return false;
      while (slots_[0] != nullptr && slots_[1] != nullptr) step();
      slot = slots_[0] == nullptr ? 0 : 1;
    }
    if (step_ < next_take_) {
      if (!force) return false;
      while (step_ < next_take_) step();
    }

    auto event = std::make_unique<Event>();
    Event& e = *event;
    e.slot = slot;
    e.scale = scale_;
    e.take = step_;
    e.gain = gain_value();
    const bool worst = bench_.chance(shape.worst_percent);
    const bool fit_on = bench_.chance(shape.fit_percent);
    int64_t span = 0;
    if (fit_on) {
      span = kFirstFit + kFitBeforeLast - kFirstGate + static_cast<int64_t>(bench_.below(80));
    } else if (!worst) {
      span = bench_.chance(60)   ? static_cast<int64_t>(bench_.below(8))
             : bench_.chance(75) ? static_cast<int64_t>(bench_.below(64))
                                 : static_cast<int64_t>(bench_.below(1100));
    }
    e.last = e.take + kFirstGate + span;
    e.close = e.last + kCloseAfterLast;

    // Gate features, a disabled one final from the step after the take with 0
    for (int feature = TOTAL; feature <= PEAK; ++feature) {
      const bool enabled = worst || bench_.chance(80);
      if (enabled) {
        const bool at_last = worst || bench_.chance(40);
        e.final_at[feature] = at_last ? e.last : e.take + kFirstGate +
                                                     static_cast<int64_t>(bench_.below(
                                                         static_cast<uint64_t>(span + 1)));
        e.value[feature] = static_cast<uint32_t>(feature_value(feature));
      } else {
        e.final_at[feature] = e.take + 1;
        e.value[feature] = 0;
      }
    }
    e.final_at[TOT] = e.final_at[TOTAL];
    e.value[TOT] = e.value[TOTAL] == 0 ? 0 : static_cast<uint32_t>(bench_.below(1100));
    e.final_at[RISE] = e.final_at[PEAK] == e.take + 1 ? e.take + 1 : e.final_at[PEAK] + kRiseAfterPeak;
    e.value[RISE] = e.final_at[RISE] == e.take + 1 ? 0 : static_cast<uint32_t>(bench_.below(32));

    // Fit features
    if (fit_on) {
      const int64_t latest_fit = e.last - kFitBeforeLast;
      const int64_t fit_at = worst ? latest_fit
                                   : e.take + kFirstFit +
                                         static_cast<int64_t>(bench_.below(static_cast<uint64_t>(
                                             latest_fit - e.take - kFirstFit + 1)));
      for (int feature = FIT_A; feature <= FIT_RESIDUAL; ++feature) {
        e.final_at[feature] = feature == FIT_RESIDUAL ? fit_at + kResidualAfterFit : fit_at;
        e.value[feature] = static_cast<uint32_t>(feature_value(feature));
      }
    } else {
      for (int feature = FIT_A; feature <= FIT_RESIDUAL; ++feature) {
        e.final_at[feature] = e.take + 1;
        e.value[feature] = 0;
      }
    }

    e.scaled_at.fill(kNever);
    e.release = e.close_out() + 1 + static_cast<int64_t>(bench_.below(shape.release_max));
    next_take_ = std::max(next_take_, e.last - kNextTakeBeforeLast);
    next_take_ = std::max(next_take_, e.take + 1);
    slots_[slot] = event.get();
    events_.push_back(std::move(event));
    ++events_taken_;
    if (e.scale) ++scaled_events_;
    return true;
  }

  void drive_idle() {
    dut_.scale = scale_;
    dut_.slot_trigger = 0;
    dut_.slot_release = 0;
    dut_.raw_close = 0;
    dut_.raw_final = 0;
    dut_.trigger_gain = static_cast<uint16_t>(bench_.random());
    kp::put(dut_.raw_feat, bench_.random_bits(kFeatBusW));
  }

  // One step: drive the slots, run the queue model, check the outputs, tick.
  // A feature that is not final reads random bits.
  void step() {
    drive_idle();
    uint32_t finals = 0;
    kp::Bits feat = bench_.random_bits(kFeatBusW);
    unsigned trigger = 0;
    unsigned release = 0;
    unsigned close = 0;
    for (int slot = 0; slot < kSlots; ++slot) {
      const Event* e = slots_[slot];
      if (e == nullptr) continue;
      if (e->take == step_) {
        trigger |= 1u << slot;
        dut_.trigger_gain = e->gain;
      }
      if (e->release == step_) release |= 1u << slot;
      if (e->close == step_) close |= 1u << slot;
      for (int feature = 0; feature < kNumFeat; ++feature) {
        const bool final_now = e->final_at[feature] <= step_;
        if (final_now) finals |= 1u << (slot * kNumFeat + feature);
        if (final_now) put_feature(feat, slot, feature, e->value[feature]);
      }
    }
    dut_.slot_trigger = trigger;
    dut_.slot_release = release;
    dut_.raw_close = close;
    dut_.raw_final = finals;
    kp::put(dut_.raw_feat, feat);

    model_queue();
    bench_.settle();
    check_outputs(finals, feat);
    bench_.tick();

    for (int slot = 0; slot < kSlots; ++slot) {
      if (slots_[slot] != nullptr && slots_[slot]->release == step_) {
        slots_[slot] = nullptr;
        last_release_ = step_;
      }
    }
    ++step_;
  }

  static void put_feature(kp::Bits& feat, int slot, int feature, uint32_t value) {
    feat[static_cast<size_t>((slot * kSlotFeatW + feature * kFeatW) / 32)] = value;
  }

  static uint32_t get_feature(const kp::Bits& feat, int slot, int feature) {
    return feat[static_cast<size_t>((slot * kSlotFeatW + feature * kFeatW) / 32)];
  }

  // The multiplier takes one feature a step: the older slot's first, and
  // within a slot the lowest feature index, TOTAL before the rest
  void model_queue() {
    std::array<unsigned, kSlots> pending{};
    for (int slot = 0; slot < kSlots; ++slot) {
      const Event* e = slots_[slot];
      if (e == nullptr || e->take >= step_) continue;
      for (int feature = 0; feature < kNumFeat; ++feature) {
        if (is_scaled(feature) && e->final_at[feature] <= step_ && !e->issued[feature]) {
          pending[slot] |= 1u << feature;
        }
      }
    }
    if (pending[0] != 0 && pending[1] != 0) ++both_queued_;
    int pick = -1;
    for (int slot = 0; slot < kSlots; ++slot) {
      if (pending[slot] == 0) continue;
      const int other = 1 - slot;
      const bool older = pending[other] == 0 || slots_[slot]->take < slots_[other]->take;
      if (older) pick = slot;
    }
    if (pick < 0) return;
    Event& e = *slots_[pick];
    int feature = 0;
    while (((pending[pick] >> feature) & 1u) == 0) ++feature;
    e.issued[feature] = true;
    e.scaled_at[feature] = step_ + kLatency;
    const int64_t after_close = e.scaled_at[feature] - e.close;
    latest_ = std::max(latest_, after_close);
    bench_.check(after_close <= kLag, "slot %d feature %d scaled %" PRId64 " steps after its raw close",
                 pick, feature, after_close);
  }

  void check_outputs(uint32_t finals, const kp::Bits& feat) {
    const kp::Bits out = kp::get(dut_.slot_feat, kFeatBusW);
    const uint32_t out_finals = dut_.slot_final;
    for (int slot = 0; slot < kSlots; ++slot) {
      Event* e = slots_[slot];
      const bool held = e != nullptr && e->take < step_;
      const bool close_expected = e != nullptr && e->close_out() == step_;
      const bool close_seen = (dut_.slot_close >> slot) & 1u;
      bench_.check(close_seen == close_expected, "slot %d close %d, expected %d", slot, close_seen,
                  close_expected);
      if (close_expected) {
        const uint32_t all = (out_finals >> (slot * kNumFeat)) & 0xfffu;
        bench_.check(all == 0xfffu, "slot %d closes with final bits 0x%03x", slot, all);
      }

      for (int feature = 0; feature < kNumFeat; ++feature) {
        const int bit = slot * kNumFeat + feature;
        const bool final_seen = (out_finals >> bit) & 1u;
        const uint32_t value_seen = get_feature(out, slot, feature);
        if (!scale_ || !is_scaled(feature)) {
          bench_.check(final_seen == (((finals >> bit) & 1u) != 0),
                      "slot %d feature %d final %d differs from the raw one", slot, feature,
                      final_seen);
          bench_.check(value_seen == get_feature(feat, slot, feature),
                      "slot %d feature %d value 0x%08x differs from the raw 0x%08x", slot, feature,
                      value_seen, get_feature(feat, slot, feature));
          continue;
        }
        const bool final_expected = held && e->scaled_at[feature] <= step_;
        bench_.check(final_seen == final_expected,
                    "slot %d feature %d scaled final %d, expected %d (take %" PRId64 ")", slot,
                    feature, final_seen, final_expected, held ? e->take : -1);
        if (!final_expected || !final_seen) continue;
        const uint32_t want = reference(e->value[feature], e->gain, feature);
        bench_.check(value_seen == want, "slot %d feature %d: 0x%08x * 0x%04x gave 0x%08x, expected 0x%08x",
                    slot, feature, e->value[feature], e->gain, value_seen, want);
        if (e->scaled_at[feature] == step_) ++values_checked_;
      }
    }
  }

  kp::Bench<Vdut>& bench_;
  Vdut& dut_;
  bool scale_ = false;
  int64_t step_ = 0;
  int64_t next_take_ = 0;
  int64_t last_release_ = -1;
  std::array<Event*, kSlots> slots_{};
  std::vector<std::unique_ptr<Event>> events_;
  int events_taken_ = 0;
  int scaled_events_ = 0;
  int values_checked_ = 0;
  int both_queued_ = 0;
  int64_t latest_ = INT64_MIN;
};

}  // namespace

int main(int argc, char** argv) {
  kp::Bench<Vdut> bench(argc, argv, "gain", 3000000);
  Run run(bench);

  const kp::TestList tests = {
      {"random",
       [&] {
         run.reset(3);
         for (int round = 0; round < 40; ++round) {
           Shape shape;
           shape.take_percent = 5 + static_cast<unsigned>(bench.below(60));
           shape.worst_percent = static_cast<unsigned>(bench.below(40));
           shape.fit_percent = static_cast<unsigned>(bench.below(60));
           shape.release_max = bench.chance(50) ? 3 : 40;
           run.phase(bench.chance(70), shape, 100);
         }
         bench.check(run.values_checked() > 4000, "only %d scaled values checked",
                     run.values_checked());
         bench.check(run.both_queued() > 100, "both slots queued in only %d steps",
                     run.both_queued());
       }},
      {"worst",
       [&] {
         run.reset(3);
         for (int round = 0; round < 200; ++round) {
           run.worst_pair(round % 2 == 1);
           if (round % 20 == 0) run.scale_after_release();
         }
         bench.check(run.latest() <= kLag, "latest scaled final %" PRId64 " after close",
                     run.latest());
         bench.check(run.values_checked() >= 200 * 12, "only %d scaled values checked",
                     run.values_checked());
       }},
      {"reset",
       [&] {
         run.reset(3);
         Shape shape;
         shape.take_percent = 40;
         shape.worst_percent = 30;
         shape.release_max = 5;
         for (int round = 0; round < 100; ++round) run.reset_in_traffic(shape);
         bench.check(run.values_checked() > 1000, "only %d scaled values checked",
                     run.values_checked());
       }},
  };
  return kp::run_tests(bench, tests, [&] {
    run.report();
    return std::string();
  });
}
