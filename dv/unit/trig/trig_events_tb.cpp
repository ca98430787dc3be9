// Directed cases of arm, arm timeout, holdoff, event end and commits at the end
// of an event, each checked against the model and against the end rule itself
#include <algorithm>
#include <cstdlib>

#include "kp_trig_tb.h"

namespace {

kp::ChannelConfig base_config(std::mt19937_64& rng) {
  kp::ChannelConfig config = kp::random_config(rng);
  config.enable = true;
  config.step_arm = false;
  config.arm_thr = 100;
  config.freeze_timeout = 0;
  config.arm_timeout = 200;
  config.cfd_fraction = 20;
  config.cfd_delay_field = 3;
  for (int window = 0; window < kp::ChannelConfig::kWindows; ++window) {
    config.gate_start[window] = 0;
    config.gate_end[window] = -1;  // disabled
  }
  return config;
}

// Event end by the rule, from the trigger sample and the configuration
int64_t event_end(int64_t t, const kp::ChannelConfig& config) {
  const int64_t by_holdoff = t + config.holdoff;
  const int64_t by_gates = t + config.end_max() + 65;
  return by_holdoff > by_gates ? by_holdoff : by_gates;
}

// Every trigger's event covers its end index and, unless the channel arms again
// at once, not the index after it
void check_event_ends(kp::TrigBench& tb, const kp::SegmentResult& result, const kp::ChannelConfig& config,
                      int64_t last_index) {
  int checked = 0;
  for (int64_t cycle : result.dut_trigger_cycles) {
    const int64_t t = cycle - kp::kTimeLag;
    const int64_t end = event_end(t, config);
    if (end + 1 > last_index) break;
    const bool inside_end = result.records[static_cast<size_t>(end + kp::kLiveLag)].busy;
    const bool inside_after = result.records[static_cast<size_t>(end + 1 + kp::kLiveLag)].busy;
    bool arm_after = false;
    for (const kp::TriggerEvent& trigger : result.model.triggers())
      arm_after = arm_after || trigger.arm == end + 1;
    tb.bench.check(inside_end, "index %" PRId64 " ends the event of sample %" PRId64 " but is not inside",
                   end, t);
    tb.bench.check(!inside_after || arm_after,
                   "index %" PRId64 " is after the event of sample %" PRId64 " but inside", end + 1, t);
    ++checked;
  }
  tb.bench.check(checked >= 10, "only %d event ends checked", checked);
}

}  // namespace

int main(int argc, char** argv) {
  constexpr int64_t kCycles = 60000;
  kp::TrigBench tb(argc, argv, "trig_events", 10 * (kCycles + 20));
  const int64_t last_index = kCycles - kp::kLiveLag - 1;

  // Arm timeout: the crossing comes long after an arm window of 1 to 3 samples
  {
    kp::Scenario scenario;
    scenario.cycles = kCycles;
    scenario.shape.pulse_rate = 1.0 / 150;
    scenario.shape.amplitude_min = 400;
    scenario.hold_min = 1;
    scenario.hold_max = 10;
    scenario.next_config = [](std::mt19937_64& rng) {
      kp::ChannelConfig config = base_config(rng);
      config.cfd_fraction = 63;
      config.cfd_delay_field = 31;
      config.arm_timeout = static_cast<unsigned>(rng() % 4);
      config.holdoff = 5;
      return config;
    };
    const kp::SegmentResult result = tb.run_segment(scenario);
    tb.bench.check(result.model.timeouts() > 50, "only %" PRId64 " arm timeouts", result.model.timeouts());
    tb.bench.check(result.model.triggers().size() * 20 < static_cast<size_t>(result.model.timeouts()),
                   "%zu triggers with a timeout of 1 to 3", result.model.triggers().size());
  }

  // Holdoff longer than the gates, gates longer than the holdoff, and a span
  // of one index with no gate enabled, where the trigger in flight decides
  for (int style = 0; style < 3; ++style) {
    kp::ChannelConfig config;
    kp::Scenario scenario;
    scenario.cycles = kCycles;
    scenario.shape.pulse_rate = style == 2 ? 1.0 / 20 : 1.0 / 200;
    scenario.shape.amplitude_min = 400;
    scenario.hold_min = 1;
    scenario.hold_max = style == 2 ? 3 : 100;
    scenario.next_config = [&config, style](std::mt19937_64& rng) {
      config = base_config(rng);
      if (style == 0) {
        config.holdoff = 1500;
        config.gate_start[0] = -10;
        config.gate_end[0] = 100;
      } else if (style == 1) {
        config.holdoff = 10;
        config.gate_start[0] = -10;
        config.gate_end[0] = 400;
        config.gate_start[5] = 0;
        config.gate_end[5] = 600;
      } else {
        config.holdoff = 0;
      }
      return config;
    };
    const kp::SegmentResult result = tb.run_segment(scenario);
    check_event_ends(tb, result, config, last_index);
  }

  // Slow tails still above half the threshold when a short event ends: the
  // channel stays dead until the signal falls below half of it
  {
    kp::ChannelConfig config;
    kp::Scenario scenario;
    scenario.cycles = kCycles;
    scenario.shape.pulse_rate = 1.0 / 500;
    scenario.shape.amplitude_min = 150;
    scenario.shape.amplitude_max = 260;
    scenario.shape.decay_min = 100;
    scenario.shape.decay_max = 300;
    scenario.hold_min = 1;
    scenario.hold_max = 10;
    scenario.next_config = [&config](std::mt19937_64& rng) {
      config = base_config(rng);
      config.holdoff = 30;
      return config;
    };
    kp::SegmentResult result = tb.run_segment(scenario);
    int held = 0;
    for (int64_t cycle : result.dut_trigger_cycles) {
      const int64_t t = cycle - kp::kTimeLag;
      const int64_t end = event_end(t, config);
      const int64_t half = 32 * config.threshold();
      int64_t rearm = end + 1;
      while (rearm <= last_index && result.model.fe().y(rearm) >= half) ++rearm;
      if (rearm > last_index) break;
      if (rearm == end + 1) continue;
      ++held;
      for (int64_t n = end + 1; n < rearm; ++n) {
        tb.bench.check(!result.records[static_cast<size_t>(n + kp::kLiveLag)].live,
                       "index %" PRId64 " live before the tail of sample %" PRId64 " fell below half", n, t);
      }
    }
    tb.bench.check(held >= 20, "only %d events ended above half the threshold", held);
  }

  // Both slots held for good: a commit made inside the second event is taken at
  // the index after its end, although no slot is free
  {
    kp::ChannelConfig config;
    kp::Scenario scenario;
    scenario.cycles = kCycles;
    scenario.shape.pulse_rate = 1.0 / 300;
    scenario.shape.amplitude_min = 400;
    scenario.hold_forever = true;
    scenario.next_config = [&config](std::mt19937_64& rng) {
      config = base_config(rng);
      config.holdoff = 700;
      return config;
    };
    int seen = 0;
    bool committed = false;
    int64_t commit_cycle = -1;
    scenario.steer = [&](int64_t cycle, kp::Stream&, bool& commit, bool&) {
      if (cycle < 0) return;
      if (tb.bench.dut->trig_valid) ++seen;
      if (seen == 2 && !committed) {
        commit = true;
        committed = true;
        commit_cycle = cycle;
      }
    };
    const kp::SegmentResult result = tb.run_segment(scenario);
    tb.bench.check(committed, "no commit inside the second event");
    tb.bench.check(result.model.triggers().size() == 2, "%zu triggers with two slots held",
                   result.model.triggers().size());
    if (committed && result.model.triggers().size() == 2) {
      // Every set of this case has the same timing fields
      const int64_t end = event_end(result.model.triggers()[1].t, config);
      const int64_t take_cycle = end + 1 + kp::kArmLag;
      tb.bench.check(commit_cycle < take_cycle, "commit after the end of the event");
      tb.bench.check(result.records[static_cast<size_t>(take_cycle)].take,
                     "no take at index %" PRId64 ", after the event that ends at %" PRId64, end + 1, end);
      int takes = 0;
      for (const kp::CycleRecord& record : result.records) takes += record.take;
      tb.bench.check(takes == 2, "%d takes, expected the first set and the one at the event end", takes);
    }
  }

  // Both slots held by the first two pulses: later pulses cannot arm, and the
  // level freeze keeps them out of the baseline, while a real step of the
  // baseline gets through once FREEZE_TIMEOUT has run out
  {
    constexpr int kLevel = -300;
    constexpr int kStep = 250;
    constexpr int64_t kStepAt = 40000;
    constexpr unsigned kTimeout = 800;
    constexpr int64_t kTolerance = 2 * 64;
    kp::Scenario scenario;
    scenario.cycles = kCycles;
    scenario.shape.pulse_rate = 0;
    scenario.shape.level = kLevel;
    scenario.shape.noise = 2;
    scenario.shape.decay_min = 10;
    scenario.shape.decay_max = 60;
    scenario.hold_forever = true;
    scenario.next_config = [](std::mt19937_64& rng) {
      kp::ChannelConfig config = base_config(rng);
      config.bl_log2 = 6;
      config.arm_thr = 50;
      config.holdoff = 300;
      config.freeze_timeout = kTimeout;
      config.gate_start[0] = -10;
      config.gate_end[0] = 200;
      return config;
    };
    int64_t next_pulse = 2000;
    scenario.steer = [&](int64_t cycle, kp::Stream& stream, bool&, bool&) {
      const int64_t sample = cycle + 1;
      if (sample == next_pulse && sample < kStepAt - 2000) {
        stream.add_pulse(0.5, 800 + static_cast<double>(tb.rng()() % 2200));
        next_pulse += 800 + static_cast<int64_t>(tb.rng()() % 200);
      }
      if (sample == kStepAt) stream.step_level(kStep);
    };
    const kp::SegmentResult result = tb.run_segment(scenario);
    tb.bench.check(result.model.triggers().size() == 2, "%zu triggers with both slots held",
                   result.model.triggers().size());
    if (result.model.triggers().size() == 2) {
      const int64_t quiet_from = result.model.triggers()[1].end + 1000;
      const int64_t settled_from = kStepAt + kTimeout + 16 + 2 * 64 + 4;
      int64_t held_off = 0;
      int64_t stepped_off = 0;
      for (int64_t n = quiet_from; n <= last_index; ++n) {
        const int64_t baseline = result.records[static_cast<size_t>(n)].baseline;
        if (n < kStepAt) held_off = std::max<int64_t>(held_off, std::llabs(baseline - int64_t{64} * kLevel));
        if (n >= settled_from)
          stepped_off = std::max<int64_t>(stepped_off, std::llabs(baseline - int64_t{64} * (kLevel + kStep)));
      }
      std::printf("slots held: baseline within %lld/64 LSB under the pulses, %lld/64 LSB after the step\n",
                  static_cast<long long>(held_off), static_cast<long long>(stepped_off));
      tb.bench.check(held_off <= kTolerance, "pulses that cannot arm moved the baseline by %lld/64 LSB",
                     static_cast<long long>(held_off));
      tb.bench.check(stepped_off <= kTolerance, "the baseline missed the step by %lld/64 LSB",
                     static_cast<long long>(stepped_off));
    }
  }

  // A noisy channel that arms again as soon as each event ends: every commit
  // made inside an event is taken at the index after it, before the next arm
  {
    kp::ChannelConfig config;
    kp::Scenario scenario;
    scenario.cycles = kCycles;
    scenario.shape.pulse_rate = 0;
    scenario.shape.noise = 40;
    scenario.hold_min = 1;
    scenario.hold_max = 4;
    scenario.next_config = [&config](std::mt19937_64& rng) {
      config = base_config(rng);
      config.arm_thr = 0;
      config.arm_timeout = 1023;
      config.cfd_fraction = 32;
      config.cfd_delay_field = 1;
      config.holdoff = 40;
      config.gate_start[0] = -4;
      config.gate_end[0] = 10;
      return config;
    };
    int64_t commits = 0;
    int64_t next_commit = 10;
    scenario.steer = [&](int64_t cycle, kp::Stream&, bool& commit, bool&) {
      // A trigger leaves long before its event ends
      if (cycle > next_commit && cycle < kCycles - 2000 && tb.bench.dut->trig_valid &&
          !tb.bench.dut->cfg_pending) {
        commit = true;
        ++commits;
        next_commit = cycle + 900;
      }
    };
    const kp::SegmentResult result = tb.run_segment(scenario);
    int64_t takes_at_end = 0;
    int64_t quick_arms = 0;
    for (int64_t n : result.model.takes()) {
      if (n < 1 || n + 1 > last_index) continue;
      const bool was_inside = result.records[static_cast<size_t>(n - 1 + kp::kLiveLag)].busy;
      const bool dead_after = !result.records[static_cast<size_t>(n + kp::kLiveLag)].live &&
                              !result.records[static_cast<size_t>(n + 1 + kp::kLiveLag)].live &&
                              !result.records[static_cast<size_t>(n + 2 + kp::kLiveLag)].live;
      tb.bench.check(dead_after, "index %" PRId64 " or the two after it is live after a take", n);
      takes_at_end += was_inside;
      for (const kp::TriggerEvent& trigger : result.model.triggers()) {
        quick_arms += trigger.arm >= n + 3 && trigger.arm <= n + 20;
      }
    }
    tb.bench.check(commits > 20, "only %" PRId64 " commits", commits);
    tb.bench.check(takes_at_end >= commits, "%" PRId64 " of %" PRId64 " commits taken at an event end",
                   takes_at_end, commits);
    tb.bench.check(quick_arms > commits / 2, "the channel rarely armed soon after a take (%" PRId64 ")",
                   quick_arms);
  }

  tb.print_totals();
  return tb.bench.finish();
}
