// Testbench of the conditioning unit alone: the trigger's busy flag and the
// commits are a pattern the testbench draws per index
#pragma once

#include "Vdut.h"
#include "kp_fault_model.h"
#include "kp_fe_check.h"
#include "kp_tb.h"

namespace kp {

// Per index: the sample, whether the trigger has the channel inside an event,
// and whether a new set is taken there
struct FeStimulus {
  Sample sample;
  bool inside = false;
  bool hold = false;
  bool take = false;
  bool run = false;
  ChannelConfig next;  // the set taken, when take is set
};

// Lane fault outputs per cycle, and how often each fault was expected
struct FaultRecord {
  unsigned stuck = 0;
  bool over_range_run = false;
  bool drift = false;
};

struct FaultCounts {
  int64_t stuck_windows = 0;
  int64_t over_range_runs = 0;
  int64_t drifts = 0;
  int64_t drift_checks = 0;
};

struct FeRun {
  FeModel model;
  std::vector<Conditioned> records;
  std::vector<int> expected_baseline;
  std::vector<FaultRecord> faults;
  FaultCounts counts;
};

// Drives one run from reset with the given first configuration and checks every
// index against the model; returns the model for further checks
inline void run_fe(Bench<Vdut>& bench, std::mt19937_64& rng, const ChannelConfig& first,
                   const std::vector<FeStimulus>& stimulus, FeRun& run) {
  Vdut& dut = *bench.dut;
  const int64_t length = static_cast<int64_t>(stimulus.size());
  constexpr int kTakeLag = 2;    // a take for index n is driven in cycle n + 2
  constexpr int kInsideLag = 3;  // the trigger's busy and hold flags for index n in cycle n + 3
  constexpr int kStuckLag = 5;
  constexpr int kOverRangeLag = 3;
  constexpr int kDriftLag = 9;

  const int reset_cycles = 1 + static_cast<int>(rng() % 6);
  dut.rst_n = 0;
  dut.cfg_take = 0;
  dut.event_busy = 0;
  dut.tail_hold = 0;
  dut.run = 0;
  put(dut.cfg, first.pack());
  put(dut.cfg_shadow, first.pack());
  for (int i = 0; i < reset_cycles; ++i) {
    dut.s_adc_data = static_cast<uint16_t>(rng() & 0x3fff);
    dut.s_adc_valid = rng() & 1;
    dut.s_adc_overrange = rng() & 1;
    bench.tick();
  }

  // The configuration in effect per index: a take at n governs n already
  std::vector<ChannelConfig> config_at(static_cast<size_t>(length));
  ChannelConfig active = first;
  for (int64_t n = 0; n < length; ++n) {
    if (stimulus[static_cast<size_t>(n)].take) active = stimulus[static_cast<size_t>(n)].next;
    config_at[static_cast<size_t>(n)] = active;
  }
  const ChannelConfig decoy = random_config(rng);

  run.records.assign(static_cast<size_t>(length) + kDriftLag + 4, Conditioned());
  run.faults.assign(static_cast<size_t>(length) + kDriftLag + 4, FaultRecord());
  active = first;
  dut.rst_n = 1;
  for (int64_t k = 0; k < length + kDriftLag + 2; ++k) {
    const int64_t cycle = k - 1;
    const Sample sample = k < length ? stimulus[static_cast<size_t>(k)].sample : Sample();
    dut.s_adc_data = static_cast<uint16_t>(sample.x & 0x3fff);
    dut.s_adc_valid = sample.valid;
    dut.s_adc_overrange = sample.overrange;
    const int64_t take_index = cycle - kTakeLag;
    const int64_t inside_index = cycle - kInsideLag;
    const bool take =
        take_index >= 0 && take_index < length && stimulus[static_cast<size_t>(take_index)].take;
    dut.cfg_take = take;
    const bool inside_known = inside_index >= 0 && inside_index < length;
    dut.event_busy = inside_known && stimulus[static_cast<size_t>(inside_index)].inside;
    dut.tail_hold = inside_known && stimulus[static_cast<size_t>(inside_index)].hold;
    dut.run = cycle >= 0 && cycle < length && stimulus[static_cast<size_t>(cycle)].run;
    put(dut.cfg, active.pack());
    put(dut.cfg_shadow, take ? stimulus[static_cast<size_t>(take_index)].next.pack() : decoy.pack());
    bench.settle();
    if (cycle >= 0) {
      run.records[static_cast<size_t>(cycle)].level_over = dut.level_over;
      run.records[static_cast<size_t>(cycle)].level_quiet = dut.level_quiet;
    }
    if (take) active = stimulus[static_cast<size_t>(take_index)].next;

    bench.tick();
    capture_conditioned(dut, run.records[static_cast<size_t>(k)]);
    FaultRecord& fault = run.faults[static_cast<size_t>(k)];
    fault.stuck = dut.fault_stuck;
    fault.over_range_run = dut.fault_ovr_run;
    fault.drift = dut.fault_drift;
  }

  // Reference, index by index
  LaneFaultModel lane;
  DriftInputs drift_in;
  for (int64_t n = 0; n < length; ++n) {
    const FeStimulus& in = stimulus[static_cast<size_t>(n)];
    const ChannelConfig& config = config_at[static_cast<size_t>(n)];
    run.model.condition(n, in.sample, config);
    run.model.restore(n, in.inside || in.hold, config, in.take);

    const FaultConfig fault = FaultConfig::of(config);
    const unsigned stuck = lane.stuck(in.sample, fault, in.take, run.model.over(n));
    const bool over_range_run = lane.over_range_run(in.sample, fault);
    const FaultRecord& seen_stuck = run.faults[static_cast<size_t>(n + kStuckLag)];
    const FaultRecord& seen_over = run.faults[static_cast<size_t>(n + kOverRangeLag)];
    bench.check(seen_stuck.stuck == stuck, "stuck bits %04x after sample %" PRId64 ", expected %04x",
                seen_stuck.stuck, n, stuck);
    bench.check(seen_over.over_range_run == over_range_run, "over-range run at sample %" PRId64, n);
    if (stuck != 0) ++run.counts.stuck_windows;
    if (over_range_run) ++run.counts.over_range_runs;
    drift_in.baseline.push_back(run.model.baseline_at(n));
    drift_in.applied.push_back(run.model.applied());
    drift_in.run.push_back(in.run);

    check_conditioned(bench, run.model, n, run.records[static_cast<size_t>(n)],
                      run.records[static_cast<size_t>(n + 1)],
                      run.records[static_cast<size_t>(n + kTakeLag)]);
    run.expected_baseline.push_back(run.model.baseline_at(n));
    if (bench.errors() > 20) bench.fatal("too many mismatches");
  }

  // Drift, for every index a trigger could have: none where a take lands in
  // the two indices before it or at the index itself
  drift_in.replaced = run.model.replaced();
  int64_t last_take = -1;
  for (int64_t n = 0; n < length; ++n) {
    if (stimulus[static_cast<size_t>(n)].take) last_take = n;
    bool settled = true;
    for (int64_t j = n - 2; j <= n; ++j) {
      if (j >= 0 && j < length && stimulus[static_cast<size_t>(j)].take) settled = false;
    }
    if (!settled || n + 3 >= length) continue;
    const bool expected = drift(drift_in, n, last_take, config_at[static_cast<size_t>(n)]);
    bench.check(run.faults[static_cast<size_t>(n + kDriftLag)].drift == expected,
                "drift for index %" PRId64 " is %d, expected %d", n,
                run.faults[static_cast<size_t>(n + kDriftLag)].drift, expected);
    ++run.counts.drift_checks;
    if (expected) ++run.counts.drifts;
    if (bench.errors() > 20) bench.fatal("too many mismatches");
  }
}

// Inside-event pattern of a stand-in trigger: an event opens on a rising edge
// over the level with the given chance and lasts a random length. Half the
// events are followed by a tail hold of up to 300 indices.
inline void draw_events(std::mt19937_64& rng, std::vector<FeStimulus>& stimulus, int level, unsigned percent,
                        int length_min, int length_max) {
  int64_t left = 0;
  int64_t hold_left = 0;
  int previous = 0;
  for (FeStimulus& in : stimulus) {
    if (left == 0 && in.sample.valid && previous < level && in.sample.x >= level && rng() % 100 < percent) {
      left = length_min + static_cast<int64_t>(rng() % static_cast<uint64_t>(length_max - length_min + 1));
      hold_left = (rng() & 1) ? 1 + static_cast<int64_t>(rng() % 300) : 0;
    }
    previous = in.sample.valid ? in.sample.x : 0;
    in.inside = left > 0;
    in.hold = left == 0 && hold_left > 0;
    if (left > 0) {
      --left;
    } else if (hold_left > 0) {
      --hold_left;
    }
  }
}

}  // namespace kp
