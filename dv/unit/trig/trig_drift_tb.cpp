// Lane faults through the whole channel: STUCK and DRIFT reasons in the slots,
// sticky STUCK and OVR_FAULT status with clears, baseline ramps and RUN edges
#include "../fe/kp_fault_model.h"
#include "../fe/kp_fe_check.h"
#include "Vdut.h"
#include "kp_slot_meta.h"
#include "kp_tb.h"
#include "kp_trig_model.h"
#include "kp_trig_tb.h"

namespace {

constexpr int kReasonStuck = 0;
constexpr int kReasonDrift = 3;
constexpr unsigned kStuckMask = 0x3fffu;
constexpr int kOverRangeFault = 16;
constexpr int kStuckStatusLag = 6;      // a window ending with sample w, in the status from cycle w + 6
constexpr int kOverRangeStatusLag = 4;  // an over-range run at sample n, from cycle n + 4

struct Record : kp::ChannelCycle {
  bool run = false;
  uint32_t status = 0;
  uint32_t clear = 0;
};

}  // namespace

int main(int argc, char** argv) {
  constexpr int kSegments = 8;
  constexpr int64_t kCycles = 30000;
  kp::Bench<Vdut> bench(argc, argv, "trig_drift", kSegments * (kCycles + 40));
  std::mt19937_64 rng(bench.random());
  Vdut& dut = *bench.dut;
  int64_t triggers = 0;
  int64_t stuck_events = 0;
  int64_t drift_events = 0;
  int64_t clean_events = 0;
  int64_t over_range_faults = 0;

  for (int segment = 0; segment < kSegments; ++segment) {
    kp::reset_channel(bench);

    // Slow and fast ramps of +/-200 LSB, stuck bits in the odd segments and
    // over-range bursts in every segment
    const bool fast = segment % 2 == 0;
    const double step = (fast ? 200.0 / 1500 : 200.0 / 12000) * ((segment / 2) % 2 == 0 ? 1 : -1);
    const int64_t ramp_start = 6000 + static_cast<int64_t>(rng() % 4000);
    const int stuck_bit = static_cast<int>(rng() % 13);
    const bool stuck_value = (rng() & 1) != 0;
    kp::StreamShape shape;
    shape.pulse_rate = 1.0 / 200;
    shape.amplitude_min = 300;
    shape.amplitude_max = 9000;
    shape.level = static_cast<double>(rng() % 200) - 100;
    shape.gap_rate = 1.0 / 6000;
    kp::Stream stream(shape, rng());
    const uint64_t time_base = rng() & kp::kTimeMask;

    auto make_config = [&]() {
      kp::ChannelConfig config = kp::random_config(rng);
      config.enable = true;
      config.arm_thr = 60 + static_cast<unsigned>(rng() % 100);
      config.arm_timeout = 200;
      config.holdoff = static_cast<unsigned>(rng() % 100);
      config.gate_start[0] = -static_cast<int>(rng() % 20);
      config.gate_end[0] = 20 + static_cast<int>(rng() % 150);
      kp::FaultConfig fault;
      fault.stuck_window = 64 + static_cast<unsigned>(rng() % 1000);
      fault.ovr_run_limit = 1 + static_cast<unsigned>(rng() % 6);
      fault.drift_dist = rng() % 3 == 0 ? 0 : 64 * (40 + static_cast<unsigned>(rng() % 100));
      fault.drift_slope = rng() % 3 == 0 ? 0 : 1 + static_cast<unsigned>(rng() % 400);
      fault.bl_ref = 64 * static_cast<int>(shape.level) + static_cast<int>(rng() % 2000) - 1000;
      fault.capture = (rng() & 1) != 0;
      fault.apply(config);
      return config;
    };
    kp::ChannelState state;
    state.shadows.push_back(make_config());
    std::vector<kp::Sample> samples;
    std::vector<Record> records(static_cast<size_t>(kCycles) + 2);
    std::vector<kp::Bits> metas(static_cast<size_t>(kCycles) + 2);
    bool running = true;
    auto release_delay = [&]() -> int64_t { return 1 + static_cast<int64_t>(rng() % 100); };

    dut.rst_n = 1;
    for (int64_t k = 0; k <= kCycles; ++k) {
      const int64_t cycle = k - 1;
      if (k > ramp_start && std::abs(static_cast<double>(k - ramp_start) * step) <= 200) {
        stream.step_level(step);
      }
      kp::Sample sample = stream.next();
      if (segment % 2 == 1 && k > kCycles / 2) kp::force_bit(sample, stuck_bit, stuck_value);
      if (rng() % 8000 == 0) {
        for (int i = 0; i < 6; ++i) stream.add_pulse(i, 20000);
      }
      samples.push_back(sample);

      kp::ChannelControl control;
      control.commit = cycle == 2 || rng() % 6000 == 0;
      if (rng() % 12000 == 0) running = !running;
      control.run = running;
      if (cycle > 0 && rng() % 2000 == 0) {
        control.status_clear = static_cast<uint32_t>(rng()) & (kStuckMask | 1u << kOverRangeFault);
      }
      control.time_lagged = (time_base + static_cast<uint64_t>(cycle + 1 - kp::kTimeLag)) & kp::kTimeMask;

      const kp::ChannelCycle seen = kp::drive_channel(bench, state, k, sample, control, release_delay, make_config);
      if (cycle >= 0) {
        Record& record = records[static_cast<size_t>(cycle)];
        static_cast<kp::ChannelCycle&>(record) = seen;
        record.run = running;
        record.clear = control.status_clear;
      }

      bench.tick();
      records[static_cast<size_t>(k)].status = dut.status;
      metas[static_cast<size_t>(k)] = kp::get(dut.slot_meta, 2 * kp::kMetaWidth);
    }

    // Reference per index: channel, lane faults and the drift inputs
    kp::ChannelModel model(kp::reset_config());
    kp::LaneFaultModel lane;
    kp::DriftInputs drift_in;
    std::vector<kp::ChannelConfig> config_at;
    std::vector<unsigned> stuck_at;
    std::vector<bool> over_range_at;
    std::vector<int64_t> last_take_at;
    int64_t last_take = -1;
    const int64_t last_index = kCycles - kp::kLiveLag - 1;
    for (int64_t n = 0; n <= last_index; ++n) {
      const Record& at_arm = records[static_cast<size_t>(n + kp::kArmLag)];
      const kp::IndexInputs in =
          kp::channel_inputs(state, samples[static_cast<size_t>(n)], records[static_cast<size_t>(n)].run, at_arm);
      const kp::IndexOutputs out = model.step(n, in);
      bench.check(at_arm.take == out.take, "take at index %" PRId64, n);
      if (out.take) last_take = n;
      const kp::FaultConfig fault = kp::FaultConfig::of(model.config());
      config_at.push_back(model.config());
      stuck_at.push_back(lane.stuck(in.sample, fault, out.take, model.fe().over(n)));
      over_range_at.push_back(lane.over_range_run(in.sample, fault));
      last_take_at.push_back(last_take);
      drift_in.baseline.push_back(model.fe().baseline_at(n));
      drift_in.applied.push_back(model.fe().applied());
      drift_in.run.push_back(in.run);
      if (bench.errors() > 20) bench.fatal("too many mismatches");
    }
    drift_in.replaced = model.fe().replaced();

    // Sticky status: a clear at an edge loses to a fault arriving at that edge
    unsigned stuck_status = 0;
    bool over_range_status = false;
    for (int64_t cycle = 1; cycle <= last_index; ++cycle) {
      const uint32_t clear = records[static_cast<size_t>(cycle - 1)].clear;
      const int64_t window_end = cycle - kStuckStatusLag;
      const int64_t run_end = cycle - kOverRangeStatusLag;
      const unsigned judged = window_end >= 0 ? stuck_at[static_cast<size_t>(window_end)] : 0;
      const bool run_fault = run_end >= 0 && over_range_at[static_cast<size_t>(run_end)];
      stuck_status = judged | (stuck_status & ~clear & kStuckMask);
      over_range_status = run_fault || (over_range_status && ((clear >> kOverRangeFault) & 1u) == 0);
      if (run_fault) ++over_range_faults;
      const uint32_t status = records[static_cast<size_t>(cycle)].status;
      bench.check((status & kStuckMask) == stuck_status,
                  "STUCK status %04x in cycle %" PRId64 ", expected %04x", status & kStuckMask, cycle,
                  stuck_status);
      bench.check(((status >> kOverRangeFault) & 1u) == over_range_status,
                  "OVR_FAULT in cycle %" PRId64 " is not %d", cycle, over_range_status);
      if (bench.errors() > 20) bench.fatal("too many mismatches");
    }

    // Reasons at the trigger: the STUCK status as it stands at the trigger
    // index t + 1, and drift for that index
    size_t matched = 0;
    for (const kp::TriggerEvent& want : model.triggers()) {
      if (want.t + kp::kTimeLag + 1 > last_index) break;
      if (matched >= state.triggers.size()) break;
      const int64_t cycle = state.triggers[matched].first;
      const int slot = state.triggers[matched].second;
      ++matched;
      bench.check(cycle == want.t + kp::kTimeLag, "slot trigger in cycle %" PRId64 " for sample %" PRId64,
                  cycle, want.t);
      const int64_t n = want.t + 1;
      const bool stuck = (records[static_cast<size_t>(n)].status & kStuckMask) != 0;
      const bool drifted =
          kp::drift(drift_in, n, last_take_at[static_cast<size_t>(n)], config_at[static_cast<size_t>(n)]);
      const kp::Bits& meta = metas[static_cast<size_t>(cycle + 1)];
      const uint64_t reasons = kp::meta_field(meta, slot, kp::kMetaReason, 12);
      bench.check(((reasons >> kReasonStuck) & 1u) == stuck, "STUCK reason of the trigger at sample %" PRId64,
                  want.t);
      bench.check(((reasons >> kReasonDrift) & 1u) == drifted,
                  "DRIFT reason of the trigger at sample %" PRId64, want.t);
      stuck_events += stuck;
      drift_events += drifted;
      clean_events += !stuck && !drifted;
    }
    triggers += static_cast<int64_t>(matched);
  }

  std::printf("triggers %lld, stuck %lld, drift %lld, neither %lld, over-range faults %lld\n",
              static_cast<long long>(triggers), static_cast<long long>(stuck_events),
              static_cast<long long>(drift_events), static_cast<long long>(clean_events),
              static_cast<long long>(over_range_faults));
  bench.check(triggers > 150, "only %lld triggers", static_cast<long long>(triggers));
  bench.check(stuck_events > 20 && drift_events > 20 && clean_events > 20,
              "too few events of a kind: stuck %lld, drift %lld, neither %lld",
              static_cast<long long>(stuck_events), static_cast<long long>(drift_events),
              static_cast<long long>(clean_events));
  bench.check(over_range_faults > 0, "no over-range run");
  return bench.finish();
}
