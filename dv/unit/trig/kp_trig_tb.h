// Testbench of conditioning and trigger: lane stimulus, the register and slot
// behaviour of the channel around the two units, and the check against the model
#pragma once

#include <functional>

#include "../fe/kp_fe_check.h"
#include "Vdut.h"
#include "kp_tb.h"
#include "kp_trig_model.h"

namespace kp {

// One cycle of the run, as seen around the units
struct CycleRecord : Conditioned {
  bool run = false;
  bool slot_free = false;
  bool pending = false;
  int64_t commit_edge = 0;
  size_t shadow = 0;
  bool take = false;
  bool busy = false;
  bool hold = false;
  bool live = false;
  bool trig_valid = false;
  uint64_t trig_time = 0;
  int trig_fine = 0;
};

// How a segment of the run is driven
struct Scenario {
  int64_t cycles = 20000;
  StreamShape shape;
  int reset_min = 1;
  int reset_max = 8;
  double commit_rate = 0;
  double shadow_write_rate = 0;
  double run_toggle_rate = 0;
  int hold_min = 20;
  int hold_max = 600;
  bool hold_forever = false;
  // Configuration of the first commit and of every later one
  std::function<ChannelConfig(std::mt19937_64&)> next_config;
  // Called once per cycle before the inputs are driven; may steer the run
  std::function<void(int64_t cycle, Stream&, bool& commit, bool& hold_forever)> steer;
};

struct SegmentResult {
  ChannelModel model{reset_config()};
  std::vector<CycleRecord> records;
  std::vector<int64_t> dut_trigger_cycles;
  int64_t live_count = 0;
};

// Directed arm and restorer cases: 40 LSB threshold, CFD of 16/64 over three
// samples, holdoff 64, 1024-sample freeze timeout and every window off
inline ChannelConfig directed_config(std::mt19937_64& rng) {
  ChannelConfig config = random_config(rng);
  config.enable = true;
  config.step_arm = false;
  config.arm_thr = 40;
  config.freeze_timeout = 1024;
  config.arm_timeout = 6;
  config.holdoff = 64;
  config.cfd_fraction = 16;
  config.cfd_delay_field = 2;
  for (int window = 0; window < ChannelConfig::kWindows; ++window) {
    config.gate_start[window] = 0;
    config.gate_end[window] = -1;
  }
  return config;
}

// A class template, so that the channel testbenches, whose top has other
// ports, can include this header for the step below
template <typename Dut>
class TrigBenchOf {
 public:
  TrigBenchOf(int argc, char** argv, const char* name, uint64_t max_cycles)
      : bench(argc, argv, name, max_cycles) {
    rng_.seed(bench.random());
  }

  // Runs one segment from reset and checks it; the result stays for the caller
  SegmentResult run_segment(const Scenario& scenario) {
    Dut& dut = *bench.dut;
    SegmentResult result;
    std::vector<Sample> samples;
    std::vector<ChannelConfig> shadows;

    // Reset with junk on the lane
    const int reset_cycles =
        scenario.reset_min + static_cast<int>(rng_() % (scenario.reset_max - scenario.reset_min + 1));
    dut.rst_n = 0;
    dut.cfg_pending = 0;
    dut.fit_setting = 0;
    dut.bank_history = 0;
    put(dut.cfg, reset_config().pack());
    put(dut.cfg_shadow, reset_config().pack());
    for (int i = 0; i < reset_cycles; ++i) {
      dut.s_adc_data = static_cast<uint16_t>(rng_() & 0x3fff);
      dut.s_adc_valid = rng_() & 1;
      dut.s_adc_overrange = rng_() & 1;
      dut.run = rng_() & 1;
      dut.slot_free = rng_() & 1;
      bench.tick();
    }

    Stream stream(scenario.shape, rng_());
    const uint64_t time_base = rng_() & kTimeMask;
    ChannelConfig active = reset_config();
    ChannelConfig shadow = scenario.next_config(rng_);
    shadows.push_back(shadow);
    bool pending = false;
    int64_t commit_edge = 0;
    const int64_t first_commit = static_cast<int64_t>(rng_() % 8) - 1;
    bool run = true;
    bool hold_forever = scenario.hold_forever;
    std::vector<int64_t> releases;  // cycle whose release pulse frees a slot
    bool trigger_before = false;
    result.records.resize(static_cast<size_t>(scenario.cycles) + 2);

    dut.rst_n = 1;
    for (int64_t k = 0; k <= scenario.cycles; ++k) {
      const int64_t cycle = k - 1;  // the cycle before edge k
      bool commit = cycle == first_commit || rng_unit() < scenario.commit_rate;
      if (scenario.steer) scenario.steer(cycle, stream, commit, hold_forever);

      const Sample sample = stream.next();
      samples.push_back(sample);
      dut.s_adc_data = static_cast<uint16_t>(sample.x & 0x3fff);
      dut.s_adc_valid = sample.valid;
      dut.s_adc_overrange = sample.overrange;

      if (rng_unit() < scenario.run_toggle_rate) run = !run;
      const bool slot_free = releases.size() < 2;
      put(dut.cfg, active.pack());
      put(dut.cfg_shadow, shadow.pack());
      dut.cfg_pending = pending;
      dut.run = run;
      dut.slot_free = slot_free;
      dut.time_lagged = (time_base + static_cast<uint64_t>(cycle + 1 - kTimeLag)) & kTimeMask;
      bench.settle();

      const bool take = dut.cfg_take;
      if (cycle >= 0) {
        CycleRecord& record = result.records[static_cast<size_t>(cycle)];
        record.run = run;
        record.slot_free = slot_free;
        record.pending = pending;
        record.commit_edge = commit_edge;
        record.shadow = shadows.size() - 1;
        record.take = take;
        record.level_over = dut.level_over;
        record.level_quiet = dut.level_quiet;
      }

      // Channel register and commit behaviour at edge k
      if (take) active = shadow;
      const bool still_pending = pending && !take;
      if (commit && !still_pending) commit_edge = k;
      pending = still_pending || commit;
      if (commit || rng_unit() < scenario.shadow_write_rate) {
        shadow = scenario.next_config(rng_);
        shadows.push_back(shadow);
      }

      bench.tick();

      CycleRecord& now = result.records[static_cast<size_t>(k)];
      capture_conditioned(dut, now);
      now.busy = dut.event_busy;
      now.hold = dut.tail_hold;
      now.live = dut.live;
      now.trig_valid = dut.trig_valid;
      now.trig_time = dut.trig_time;
      now.trig_fine = dut.trig_fine;

      // Slots as the integrators hold them: busy from the cycle after the
      // trigger, free again from the cycle after the release
      if (trigger_before) {
        const int span = scenario.hold_max - scenario.hold_min + 1;
        releases.push_back(k + scenario.hold_min +
                           static_cast<int64_t>(rng_() % static_cast<uint64_t>(span)));
      }
      for (size_t i = 0; i < releases.size();) {
        if (releases[i] < k && !hold_forever) {
          releases[i] = releases.back();
          releases.pop_back();
        } else {
          ++i;
        }
      }
      trigger_before = now.trig_valid;
      if (now.trig_valid) {
        bench.check(releases.size() < 2, "trigger at cycle %" PRId64 " with both slots held", k);
        result.dut_trigger_cycles.push_back(k);
      }
    }

    // Reference run over the indices whose outputs were all seen
    const int64_t last_index = scenario.cycles - kLiveLag - 1;
    for (int64_t cycle = 0; cycle < kArmLag; ++cycle) {
      bench.check(!result.records[static_cast<size_t>(cycle)].take, "take in cycle %" PRId64 " after reset",
                  cycle);
    }
    for (int64_t n = 0; n <= last_index; ++n) {
      const CycleRecord& at_arm = result.records[static_cast<size_t>(n + kArmLag)];
      IndexInputs in;
      in.sample = samples[static_cast<size_t>(n)];
      in.run = result.records[static_cast<size_t>(n)].run;
      in.slot_free = at_arm.slot_free;
      in.pending = at_arm.pending;
      in.commit_edge = at_arm.commit_edge;
      in.shadow = shadows[at_arm.shadow];
      const IndexOutputs out = result.model.step(n, in);
      compare(n, result, out);
      if (out.live) ++result.live_count;
      if (bench.errors() > 20) bench.fatal("too many mismatches");
    }

    // Triggers, in order, with exact timestamp and fine time
    std::vector<TriggerEvent> expected;
    for (const TriggerEvent& trigger : result.model.triggers()) {
      if (trigger.t + kTimeLag <= last_index) expected.push_back(trigger);
    }
    size_t seen = 0;
    for (int64_t cycle : result.dut_trigger_cycles) {
      if (cycle - kTimeLag > last_index - kTimeLag) break;
      const int64_t t = cycle - kTimeLag;
      const CycleRecord& record = result.records[static_cast<size_t>(cycle)];
      if (seen >= expected.size()) {
        bench.check(false, "unexpected trigger for sample %" PRId64, t);
        break;
      }
      const TriggerEvent& want = expected[seen++];
      bench.check(want.t == t, "trigger for sample %" PRId64 ", expected %" PRId64, t, want.t);
      bench.check(record.trig_fine == want.fine, "fine time %d for sample %" PRId64 ", expected %d",
                  record.trig_fine, t, want.fine);
      const uint64_t want_time = (time_base + static_cast<uint64_t>(want.t)) & kTimeMask;
      bench.check(record.trig_time == want_time,
                  "timestamp 0x%" PRIx64 " for sample %" PRId64 ", expected 0x%" PRIx64, record.trig_time, t,
                  want_time);
    }
    bench.check(seen == expected.size(), "%zu triggers seen, %zu expected", seen, expected.size());

    total_triggers += static_cast<int64_t>(expected.size());
    total_timeouts += result.model.timeouts();
    total_takes += static_cast<int64_t>(result.model.takes().size());
    total_live += result.live_count;
    total_indices += last_index + 1;
    total_blocks += result.model.fe().blocks();
    return result;
  }

  void print_totals() {
    std::printf("indices %" PRId64 ", live %" PRId64 ", triggers %" PRId64 ", timeouts %" PRId64
                ", takes %" PRId64 ", baseline updates %" PRId64 ", held indices %" PRId64 "\n",
                total_indices, total_live, total_triggers, total_timeouts, total_takes, total_blocks, total_holds);
  }

  double rng_unit() { return static_cast<double>(rng_() >> 11) / 9007199254740992.0; }
  std::mt19937_64& rng() { return rng_; }

  Bench<Dut> bench;
  int64_t total_triggers = 0;
  int64_t total_timeouts = 0;
  int64_t total_takes = 0;
  int64_t total_live = 0;
  int64_t total_indices = 0;
  int64_t total_blocks = 0;
  int64_t total_holds = 0;

 private:
  void compare(int64_t n, SegmentResult& result, const IndexOutputs& out) {
    FeModel& fe = result.model.fe();
    const CycleRecord& out_cycle = result.records[static_cast<size_t>(n + 1)];
    const CycleRecord& arm_cycle = result.records[static_cast<size_t>(n + kArmLag)];
    const CycleRecord& live_cycle = result.records[static_cast<size_t>(n + kLiveLag)];
    check_conditioned(bench, fe, n, result.records[static_cast<size_t>(n)], out_cycle, arm_cycle);
    bench.check(arm_cycle.take == out.take, "take at index %" PRId64 " is %d, expected %d", n, arm_cycle.take,
                out.take);
    bench.check(live_cycle.live == out.live, "live at index %" PRId64 " is %d, expected %d", n,
                live_cycle.live, out.live);
    bench.check(live_cycle.busy == out.inside, "inside at index %" PRId64 " is %d, expected %d", n,
                live_cycle.busy, out.inside);
    bench.check(live_cycle.hold == out.hold, "tail hold at index %" PRId64 " is %d, expected %d", n,
                live_cycle.hold, out.hold);
    if (out.hold) ++total_holds;
  }

  std::mt19937_64 rng_;
};

using TrigBench = TrigBenchOf<Vdut>;

// Commit and slot state that a testbench of kp_channel keeps across cycles
struct ChannelState {
  std::vector<ChannelConfig> shadows;
  bool pending = false;
  int64_t commit_edge = 0;
  int64_t release_at[2] = {-100, -100};
  std::vector<std::pair<int64_t, int>> triggers;  // cycle of slot_trigger, slot
  std::vector<std::pair<int64_t, int>> closes;    // cycle of slot_close, slot
};

// Take and slot state of the cycle before an edge, as the reference reads it
struct ChannelCycle {
  bool slot_free = false;
  bool pending = false;
  int64_t commit_edge = 0;
  size_t shadow = 0;
  bool take = false;
};

// Inputs of a cycle besides the lane
struct ChannelControl {
  bool run = true;
  uint32_t status_clear = 0;
  uint64_t time_lagged = 0;
  bool commit = false;
};

// Fit settings of both banks cleared, bank 0 active and the weight port idle
template <typename Dut>
void clear_fit(Dut& dut) {
  dut.fit_setting = 0;
  dut.bank_history = 0;
  dut.host_valid = 0;
  dut.host_write = 0;
  dut.host_clear = 0;
  dut.host_bank = 0;
  dut.host_addr = 0;
  dut.host_wdata = 0;
}

// No LED window and a gain of 1.0, with scaling off: the features stay raw
template <typename Dut>
void clear_led(Dut& dut) {
  dut.led_window = 0;
  dut.gain = 0x4000;
  dut.scale = 0;
}

// Three cycles of reset with the channel's controls low
template <typename Dut>
void reset_channel(Bench<Dut>& bench) {
  Dut& dut = *bench.dut;
  clear_fit(dut);
  clear_led(dut);
  dut.rst_n = 0;
  dut.cfg_pending = 0;
  dut.slot_release = 0;
  dut.status_clear = 0;
  dut.run = 0;
  for (int i = 0; i < 3; ++i) bench.tick();
}

// What the reference takes at an index: its sample and RUN, and the slots and
// commit as they stood kArmLag cycles later
inline IndexInputs channel_inputs(const ChannelState& state, const Sample& sample, bool run,
                                  const ChannelCycle& at_arm) {
  IndexInputs in;
  in.sample = sample;
  in.run = run;
  in.slot_free = at_arm.slot_free;
  in.pending = at_arm.pending;
  in.commit_edge = at_arm.commit_edge;
  in.shadow = state.shadows[at_arm.shadow];
  return in;
}

// One cycle of kp_channel up to its edge k: lane sample in, slot releases,
// shadow and pending, settle, then the take and slot state. A closed slot is
// released release_delay() cycles after its close, or never when that is
// negative, and a commit makes next_shadow() the new shadow set.
template <typename Dut>
ChannelCycle drive_channel(Bench<Dut>& bench, ChannelState& state, int64_t k, const Sample& sample,
                           const ChannelControl& control, const std::function<int64_t()>& release_delay,
                           const std::function<ChannelConfig()>& next_shadow) {
  Dut& dut = *bench.dut;
  const int64_t cycle = k - 1;
  dut.s_adc_data = static_cast<uint16_t>(sample.x & 0x3fff);
  dut.s_adc_valid = sample.valid;
  dut.s_adc_overrange = sample.overrange;

  uint32_t release = 0;
  for (int slot = 0; slot < 2; ++slot) {
    if (state.release_at[slot] == cycle) release |= 1u << slot;
  }
  put(dut.cfg_shadow, state.shadows.back().pack());
  dut.cfg_pending = state.pending;
  dut.run = control.run;
  dut.slot_release = release;
  dut.status_clear = control.status_clear;
  dut.time_lagged = control.time_lagged;
  bench.settle();

  ChannelCycle now;
  now.slot_free = (dut.slot_busy & 3u) != 3u;
  now.pending = state.pending;
  now.commit_edge = state.commit_edge;
  now.shadow = state.shadows.size() - 1;
  now.take = dut.cfg_take;
  for (int slot = 0; slot < 2; ++slot) {
    if ((dut.slot_trigger >> slot) & 1u) state.triggers.push_back({cycle, slot});
    if ((dut.slot_close >> slot) & 1u) {
      state.closes.push_back({cycle, slot});
      const int64_t delay = release_delay();
      if (delay >= 0) state.release_at[slot] = cycle + delay;
    }
  }

  const bool still_pending = state.pending && !now.take;
  if (control.commit && !still_pending) state.commit_edge = k;
  state.pending = still_pending || control.commit;
  if (control.commit) state.shadows.push_back(next_shadow());
  return now;
}

}  // namespace kp
