// Reference of one channel's arm, CFD trigger, events, live time and commits,
// per sample index, from the Channel processing rules
#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "../fe/kp_fe_model.h"

namespace kp {

// Channel pipeline as the design documents it
constexpr int kArmLag = 2;       // the arm stage handles index n in cycle n + 2
constexpr int kLiveLag = 3;      // live and busy for index n in cycle n + 3
constexpr int kTimeLag = 10;     // trigger for sample t in cycle t + 10
constexpr int kSettle = 2;       // no arm at a take index n nor at n + 1 and n + 2
constexpr int kFlightFirst = 2;  // no arm or take at t + 2 .. t + 8 while the trigger is in flight
constexpr int kFlightLast = 8;

struct TriggerEvent {
  int64_t arm = 0;
  int64_t t = 0;
  int64_t end = 0;
  int fine = 0;
  int delay = 0;
  unsigned fraction = 0;
};

// What the channel sees at index n from outside the sample lane: RUN as it
// stands in cycle n, the rest as the arm stage sees it in cycle n + 2
struct IndexInputs {
  Sample sample;
  bool run = false;
  bool slot_free = false;
  bool pending = false;
  int64_t commit_edge = 0;  // edge w at which the pending commit's write completed
  ChannelConfig shadow;
};

// How tail holds ended: at a take, at an arm, at FREEZE_TIMEOUT after the
// event's end, or TAIL_GUARD after the re-arm
struct HoldEnds {
  int64_t take = 0;
  int64_t arm = 0;
  int64_t bound = 0;
  int64_t guard = 0;
};

struct IndexOutputs {
  bool take = false;
  bool arm = false;
  bool live = false;
  bool inside = false;
  bool hold = false;
};

class ChannelModel {
 public:
  explicit ChannelModel(const ChannelConfig& initial) : config_(initial) {}

  // The fit window's close offset FIT_END + 24 of the bank that the trigger
  // for sample t latches, or -64 when that bank has the fit off
  void set_fit_close(std::function<int(int64_t t)> fit_close) { fit_close_ = std::move(fit_close); }

  // Exact crossing of the spec: the largest f with 64*s[t] + f*(s[t+1]-s[t]) < 0
  static int fine_time(int64_t before, int64_t after) {
    for (int f = 63; f >= 0; --f) {
      if (64 * before + f * (after - before) < 0) return f;
    }
    return -1;
  }

  IndexOutputs step(int64_t n, const IndexInputs& in) {
    // Where the channel stands at n, from events armed before it
    const bool searching = phase_ == Phase::kSearch;
    const bool in_event = phase_ == Phase::kEvent && n <= end_;
    const bool idle = !searching && !in_event;

    bool in_flight = false;
    for (const TriggerEvent& trigger : triggers_recent_) {
      in_flight = in_flight || (n >= trigger.t + kFlightFirst && n <= trigger.t + kFlightLast);
    }

    // A set taken at n governs n already
    IndexOutputs out;
    out.take = in.pending && n >= in.commit_edge + 1 && idle && !in_flight;
    if (out.take) {
      config_ = in.shadow;
      last_take_ = n;
      takes_.push_back(n);
    }
    const ChannelConfig& cfg = config_;
    fe_.condition(n, in.sample, cfg);

    // CFD signal
    const int64_t delayed = fe_.y(n - cfg.cfd_delay());
    s_.push_back(64 * delayed - static_cast<int64_t>(cfg.cfd_fraction) * fe_.y(n));

    const bool settling = n <= kSettle || (n - last_take_) <= kSettle;
    const int64_t level = int64_t{64} * cfg.threshold();

    // Re-armed after reset, at a take, and at a valid index outside any event below half the threshold
    const bool rearmed = rearmed_ || out.take || (idle && fe_.quiet(n));
    if (rearmed && !rearmed_) rearm_index_ = n;
    // With STEP_ARM a raw rise of the threshold arms without the re-arm, and the wait for it is live
    const bool step_ready =
        cfg.enable && in.run && in.sample.valid && idle && in.slot_free && !in_flight && !settling;
    const bool available = step_ready && rearmed;
    const bool steep = n >= 1 && fe_.sample(n - 1).valid && in.sample.x - fe_.sample(n - 1).x >= cfg.threshold();
    const bool level_arm = available && fe_.y(n - 1) < level && level <= fe_.y(n);
    out.arm = level_arm || (cfg.step_arm && step_ready && steep);
    out.live = (cfg.step_arm ? step_ready : available) && !out.arm;

    // What happened while the channel waited for the re-arm
    const bool waiting = step_ready && !rearmed;
    waiting_.push_back(waiting);
    if (waiting) {
      ++waits_;
      if (steep) ++steep_in_wait_;
      if (out.arm) ++arms_in_wait_;
      if (out.live) ++waits_live_;
    }
    rearmed_ = rearmed && !out.arm;
    out.inside = !idle || out.arm;

    // Tail hold after the end of the latest event armed while re-armed, ended by a take
    if (out.arm) chained_ = !rearmed;
    if (out.inside && !chained_) {
      last_inside_ = n;
    } else if (out.take) {
      last_inside_ = -1;
    }
    out.hold = cfg.tail_guard != 0 && !out.inside && !out.take && last_inside_ >= 0 &&
               n <= last_inside_ + static_cast<int64_t>(cfg.freeze_timeout) &&
               (!rearmed || n < rearm_index_ + static_cast<int64_t>(cfg.tail_guard));
    if (held_ && !out.hold) {
      if (out.take) {
        ++hold_ends_.take;
      } else if (out.inside) {
        ++hold_ends_.arm;
      } else if (n > last_inside_ + static_cast<int64_t>(cfg.freeze_timeout)) {
        ++hold_ends_.bound;
      } else {
        ++hold_ends_.guard;
      }
    }
    held_ = out.hold;

    // A step arm searches on s' = s - (64 - F)*y[a-1]
    if (out.arm) {
      reference_ = cfg.step_arm && steep ? (64 - static_cast<int64_t>(cfg.cfd_fraction)) * fe_.y(n - 1) : 0;
      phase_ = Phase::kSearch;
      arm_ = n;
    }

    // Trigger search, from the arm through ARM_TIMEOUT
    if (phase_ == Phase::kSearch) {
      const int64_t before = n >= 1 ? s_[n - 1] - reference_ : 0;
      const int64_t now = s_[n] - reference_;
      if (n >= 1 && before < 0 && now >= 0) {
        TriggerEvent trigger;
        trigger.arm = arm_;
        trigger.t = n - 1;
        const int64_t by_holdoff = trigger.t + cfg.holdoff;
        const int emax = fit_close_ ? std::max(cfg.end_max(), fit_close_(trigger.t)) : cfg.end_max();
        const int64_t by_gates = trigger.t + emax + 65;
        trigger.end = by_holdoff > by_gates ? by_holdoff : by_gates;
        trigger.fine = fine_time(before, now);
        trigger.delay = cfg.cfd_delay();
        trigger.fraction = cfg.cfd_fraction;
        triggers_.push_back(trigger);
        triggers_recent_.push_back(trigger);
        if (triggers_recent_.size() > 8) triggers_recent_.erase(triggers_recent_.begin());
        phase_ = Phase::kEvent;
        end_ = trigger.end;
      } else if (n == arm_ + cfg.timeout()) {
        phase_ = Phase::kEvent;
        end_ = n;
        ++timeouts_;
      }
    }

    fe_.restore(n, out.inside || out.hold, cfg, out.take);
    return out;
  }

  FeModel& fe() { return fe_; }
  const FeModel& fe() const { return fe_; }
  const std::vector<TriggerEvent>& triggers() const { return triggers_; }
  const std::vector<int64_t>& takes() const { return takes_; }
  int64_t timeouts() const { return timeouts_; }
  // Indices at which the channel could arm but for the re-arm, and of those
  // the ones with a raw rise of the threshold, the arms and the live ones
  bool waiting(int64_t n) const { return n >= 0 && n < static_cast<int64_t>(waiting_.size()) && waiting_[n]; }
  int64_t waits() const { return waits_; }
  int64_t steep_in_wait() const { return steep_in_wait_; }
  int64_t arms_in_wait() const { return arms_in_wait_; }
  int64_t waits_live() const { return waits_live_; }
  const HoldEnds& hold_ends() const { return hold_ends_; }
  int64_t cfd(int64_t n) const { return s_[n]; }
  const ChannelConfig& config() const { return config_; }

 private:
  enum class Phase { kIdle, kSearch, kEvent };

  ChannelConfig config_;
  std::function<int(int64_t)> fit_close_;
  FeModel fe_;
  Phase phase_ = Phase::kIdle;
  int64_t arm_ = 0;
  int64_t reference_ = 0;
  int64_t end_ = -1;
  int64_t last_take_ = -100;
  bool rearmed_ = true;
  int64_t rearm_index_ = -1;
  int64_t last_inside_ = -1;
  bool chained_ = false;
  bool held_ = false;
  HoldEnds hold_ends_;
  int64_t timeouts_ = 0;
  std::vector<bool> waiting_;
  int64_t waits_ = 0;
  int64_t steep_in_wait_ = 0;
  int64_t arms_in_wait_ = 0;
  int64_t waits_live_ = 0;
  std::vector<int64_t> s_;
  std::vector<TriggerEvent> triggers_;
  std::vector<TriggerEvent> triggers_recent_;
  std::vector<int64_t> takes_;
};

}  // namespace kp
