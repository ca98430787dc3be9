// The whole channel with its integrators: commits through the shadow, slots that
// the testbench releases after close, lane status, and the trigger in each slot
#include "../fe/kp_fe_check.h"
#include "Vdut.h"
#include "kp_slot_meta.h"
#include "kp_tb.h"
#include "kp_trig_model.h"
#include "kp_trig_tb.h"

namespace {

constexpr int kGapSeen = 17;

bool in_led_window(int64_t index) { return index >= 0 && index % 97 < 16; }

struct Record : kp::ChannelCycle {
  kp::Conditioned conditioned;  // baseline only: the rest is inside the channel
  bool run = false;
  bool live = false;
  uint32_t status = 0;
};

}  // namespace

int main(int argc, char** argv) {
  constexpr int kSegments = 4;
  constexpr int64_t kCycles = 40000;
  kp::Bench<Vdut> bench(argc, argv, "channel_random", kSegments * (kCycles + 40));
  std::mt19937_64 rng(bench.random());
  Vdut& dut = *bench.dut;
  int64_t triggers = 0;
  int64_t held_takes = 0;
  int64_t led_triggers = 0;

  for (int segment = 0; segment < kSegments; ++segment) {
    // In the last segment the reorder buffer never releases a slot
    const bool hold_forever = segment == kSegments - 1;

    kp::reset_channel(bench);

    kp::StreamShape shape;
    shape.pulse_rate = 1.0 / 250;
    shape.amplitude_min = 300;
    shape.level = static_cast<double>(rng() % 2000) - 1000;
    shape.gap_rate = 1.0 / 4000;
    shape.gap_max = 20;
    kp::Stream stream(shape, rng());
    const uint64_t time_base = rng() & kp::kTimeMask;

    auto make_config = [&]() {
      kp::ChannelConfig config = kp::random_config(rng);
      config.enable = true;
      config.arm_thr = 60 + static_cast<unsigned>(rng() % 100);
      config.arm_timeout = 200;
      config.holdoff = hold_forever ? 600 : static_cast<unsigned>(rng() % 300);
      return config;
    };
    kp::ChannelState state;
    state.shadows.push_back(make_config());
    std::vector<kp::Sample> samples;
    std::vector<Record> records(static_cast<size_t>(kCycles) + 2);
    std::vector<kp::Bits> metas(static_cast<size_t>(kCycles) + 2);
    std::vector<bool> clears(static_cast<size_t>(kCycles) + 2, false);
    bool held_commit = false;

    // Releases after close, as the reorder buffer would
    auto release_delay = [&]() -> int64_t { return hold_forever ? -1 : 1 + static_cast<int64_t>(rng() % 300); };

    dut.rst_n = 1;
    for (int64_t k = 0; k <= kCycles; ++k) {
      const int64_t cycle = k - 1;
      const kp::Sample sample = stream.next();
      samples.push_back(sample);

      // Commits, one at the start and then now and then; with both slots held,
      // one inside the second event
      kp::ChannelControl control;
      control.commit = cycle == 2 || (!hold_forever && rng() % 5000 == 0);
      if (hold_forever && state.triggers.size() == 2 && !held_commit) {
        control.commit = true;
        held_commit = true;
      }
      const bool clear_gap = cycle > 0 && rng() % 3000 == 0;
      if (clear_gap) clears[static_cast<size_t>(cycle)] = true;
      control.status_clear = clear_gap ? 1u << kGapSeen : 0u;
      control.time_lagged = (time_base + static_cast<uint64_t>(cycle + 1 - kp::kTimeLag)) & kp::kTimeMask;

      // LED windows of 16 indices every 97, seen by the slots at their take
      dut.led_window = in_led_window(cycle - kp::kTimeLag);

      const kp::ChannelCycle seen = kp::drive_channel(bench, state, k, sample, control, release_delay, make_config);
      if (cycle >= 0) {
        Record& record = records[static_cast<size_t>(cycle)];
        static_cast<kp::ChannelCycle&>(record) = seen;
        record.run = true;
      }

      bench.tick();
      Record& now = records[static_cast<size_t>(k)];
      now.conditioned.baseline = kp::sign_extend(dut.baseline, kp::kBaselineWidth);
      now.live = dut.live;
      now.status = dut.status;
      metas[static_cast<size_t>(k)] = kp::get(dut.slot_meta, 2 * kp::kMetaWidth);
    }

    // Reference: the first commit comes inside the index range
    kp::ChannelModel model(kp::reset_config());
    const int64_t last_index = kCycles - kp::kLiveLag - 1;
    for (int64_t n = 0; n <= last_index; ++n) {
      const Record& at_arm = records[static_cast<size_t>(n + kp::kArmLag)];
      const kp::IndexInputs in =
          kp::channel_inputs(state, samples[static_cast<size_t>(n)], records[static_cast<size_t>(n)].run, at_arm);
      const kp::IndexOutputs out = model.step(n, in);
      bench.check(records[static_cast<size_t>(n)].conditioned.baseline == model.fe().baseline_at(n),
                  "baseline for sample %" PRId64, n);
      bench.check(at_arm.take == out.take, "take at index %" PRId64 " is %d, expected %d", n, at_arm.take,
                  out.take);
      bench.check(records[static_cast<size_t>(n + kp::kLiveLag)].live == out.live, "live at index %" PRId64,
                  n);

      if (bench.errors() > 20) bench.fatal("too many mismatches");
    }

    // GAP_SEEN takes the gap of the sample taken at an edge, and a clear at
    // the same edge loses to it
    bool gap_seen = false;
    for (int64_t cycle = 0; cycle < kCycles; ++cycle) {
      const bool cleared = cycle >= 1 && clears[static_cast<size_t>(cycle - 1)];
      gap_seen = !samples[static_cast<size_t>(cycle)].valid || (gap_seen && !cleared);
      bench.check(((records[static_cast<size_t>(cycle)].status >> kGapSeen) & 1u) == gap_seen,
                  "GAP_SEEN in cycle %" PRId64 " is not %d", cycle, gap_seen);
    }

    // Each slot holds the time and fine time of its trigger
    size_t matched = 0;
    for (const kp::TriggerEvent& want : model.triggers()) {
      if (want.t + kp::kTimeLag + 1 > last_index) break;
      if (matched >= state.triggers.size()) break;
      const int64_t cycle = state.triggers[matched].first;
      const int slot = state.triggers[matched].second;
      ++matched;
      bench.check(cycle == want.t + kp::kTimeLag, "slot trigger in cycle %" PRId64 " for sample %" PRId64,
                  cycle, want.t);
      const kp::Bits& meta = metas[static_cast<size_t>(cycle + 1)];
      const uint64_t want_time = (time_base + static_cast<uint64_t>(want.t)) & kp::kTimeMask;
      bench.check(kp::meta_field(meta, slot, kp::kMetaTime, 48) == want_time, "slot time for sample %" PRId64,
                  want.t);
      bench.check(static_cast<int>(kp::meta_field(meta, slot, kp::kMetaFine, 6)) == want.fine,
                  "slot fine time for sample %" PRId64, want.t);
      bench.check(kp::meta_field(meta, slot, kp::kMetaLed, 1) == (in_led_window(want.t) ? 1u : 0u),
                  "slot LED bit for sample %" PRId64, want.t);
      if (in_led_window(want.t)) ++led_triggers;
    }
    triggers += static_cast<int64_t>(matched);

    if (hold_forever) {
      // The commit made in the second event is taken at the index after its end
      bench.check(model.triggers().size() == 2, "%zu triggers with both slots held", model.triggers().size());
      if (model.triggers().size() == 2) {
        const int64_t end = model.triggers()[1].end;
        held_takes += records[static_cast<size_t>(end + 1 + kp::kArmLag)].take;
        bench.check(records[static_cast<size_t>(end + 1 + kp::kArmLag)].take,
                    "no take at index %" PRId64 " with both slots held", end + 1);
      }
    }
  }

  bench.check(led_triggers > 0, "no trigger in an LED window");
  std::printf("triggers %lld (%lld in LED windows), takes with both slots held %lld\n",
              static_cast<long long>(triggers), static_cast<long long>(led_triggers),
              static_cast<long long>(held_takes));
  bench.check(triggers > 100, "only %lld triggers", static_cast<long long>(triggers));
  return bench.finish();
}
