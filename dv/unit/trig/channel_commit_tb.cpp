// Commits right behind triggers of short events: each slot keeps the set in
// effect at its trigger, even when the event ends before the trigger reaches
// the integrators
#include "../fe/kp_fe_check.h"
#include "Vdut.h"
#include "kp_slot_meta.h"
#include "kp_tb.h"
#include "kp_trig_model.h"
#include "kp_trig_tb.h"

namespace {

constexpr int kReasonNonPos = 4;
constexpr int kReasonPaddle = 11;
constexpr int kMetaTailSel = 66;
constexpr int kMetaFitRecord = 69;
constexpr int kNumFeat = 12;
constexpr int kPaddleBit = 1;
constexpr int kTailSelLsb = 8;
constexpr int kFitRecordBit = 10;
// No bank has the fit on here, so the four fit features are final from the
// trigger like a disabled gate's. Without the fit FIT_RECORD reads 0.
constexpr unsigned kFitFeatures = 0xf00u;
#if defined(TB_ENABLE_FIT) && TB_ENABLE_FIT == 0
constexpr bool kFitBuilt = false;
#else
constexpr bool kFitBuilt = true;
#endif

// Features that a set leaves disabled are final from the trigger
unsigned disabled_features(const kp::ChannelConfig& config) {
  auto on = [&](int window) { return config.gate_end[window] >= config.gate_start[window]; };
  unsigned mask = 0;
  for (int gate = 0; gate < 5; ++gate) {
    if (!on(gate)) mask |= 1u << gate;
  }
  if (!on(5)) mask |= 3u << 5;
  if (!on(0)) mask |= 1u << 7;
  return mask;
}

}  // namespace

int main(int argc, char** argv) {
  constexpr int kSegments = 3;
  constexpr int64_t kCycles = 20000;
  kp::Bench<Vdut> bench(argc, argv, "channel_commit", kSegments * (kCycles + 40));
  std::mt19937_64 rng(bench.random());
  Vdut& dut = *bench.dut;
  int64_t triggers = 0;
  int64_t overtaken = 0;

  for (int segment = 0; segment < kSegments; ++segment) {
    kp::reset_channel(bench);

    kp::StreamShape shape;
    shape.pulse_rate = 1.0 / 70;
    shape.decay_max = 30;
    shape.amplitude_min = 300;
    shape.amplitude_max = 3000;
    shape.level = static_cast<double>(rng() % 400) - 200;
    kp::Stream stream(shape, rng());

    // Events of at most 8 indices: holdoff below 8, every window off or ending
    // at -60 or before. PADDLE and TAIL_SEL come from the random words.
    auto make_config = [&]() {
      kp::ChannelConfig config = kp::random_config(rng);
      config.enable = true;
      config.arm_thr = 60 + static_cast<unsigned>(rng() % 100);
      config.cfd_fraction = 16 + static_cast<unsigned>(rng() % 32);
      config.cfd_delay_field = static_cast<unsigned>(rng() % 4);
      config.arm_timeout = 16 + static_cast<unsigned>(rng() % 24);
      config.holdoff = static_cast<unsigned>(rng() % 8);
      for (int window = 0; window < kp::ChannelConfig::kWindows; ++window) {
        config.gate_start[window] = 0;
        config.gate_end[window] = -1;
      }
      if (rng() % 2 == 0) {
        config.gate_start[0] = -64;
        config.gate_end[0] = -64 + static_cast<int>(rng() % 5);
      }
      if (rng() % 3 == 0) {
        config.gate_start[5] = -64;
        config.gate_end[5] = -62;
      }
      return config;
    };
    kp::ChannelState state;
    state.shadows.push_back(make_config());
    std::vector<kp::Sample> samples;
    std::vector<kp::ChannelCycle> records(static_cast<size_t>(kCycles) + 2);
    std::vector<kp::Bits> metas(static_cast<size_t>(kCycles) + 2);
    std::vector<unsigned> finals(static_cast<size_t>(kCycles) + 2);
    bool was_live = false;
    auto release_delay = [&]() -> int64_t { return 1 + static_cast<int64_t>(rng() % 5); };

    dut.rst_n = 1;
    for (int64_t k = 0; k <= kCycles; ++k) {
      const int64_t cycle = k - 1;
      const kp::Sample sample = stream.next();
      samples.push_back(sample);

      // A commit as soon as the channel stops being live, which is mostly an
      // arm, so that a new set is waiting when the event ends
      kp::ChannelControl control;
      control.commit = cycle == 2 || (was_live && !dut.live);

      const kp::ChannelCycle seen = kp::drive_channel(bench, state, k, sample, control, release_delay, make_config);
      if (cycle >= 0) records[static_cast<size_t>(cycle)] = seen;
      was_live = dut.live;

      bench.tick();
      metas[static_cast<size_t>(k)] = kp::get(dut.slot_meta, 2 * kp::kMetaWidth);
      finals[static_cast<size_t>(k)] = dut.slot_final;
    }

    // Reference: takes, and the set in effect at every index
    kp::ChannelModel model(kp::reset_config());
    std::vector<kp::ChannelConfig> config_at;
    const int64_t last_index = kCycles - kp::kLiveLag - 1;
    for (int64_t n = 0; n <= last_index; ++n) {
      const kp::ChannelCycle& at_arm = records[static_cast<size_t>(n + kp::kArmLag)];
      const kp::IndexInputs in =
          kp::channel_inputs(state, samples[static_cast<size_t>(n)], true, at_arm);
      const kp::IndexOutputs out = model.step(n, in);
      config_at.push_back(model.config());
      bench.check(at_arm.take == out.take, "take at index %" PRId64 " is %d, expected %d", n, at_arm.take,
                  out.take);
      if (bench.errors() > 20) bench.fatal("too many mismatches");
    }

    // Each slot holds what the set at its trigger index t + 1 says
    size_t matched = 0;
    size_t next_take = 0;
    const std::vector<int64_t>& takes = model.takes();
    for (const kp::TriggerEvent& want : model.triggers()) {
      if (want.t + kp::kTimeLag + 1 > last_index) break;
      if (matched >= state.triggers.size()) break;
      const int64_t cycle = state.triggers[matched].first;
      const int slot = state.triggers[matched].second;
      ++matched;
      bench.check(cycle == want.t + kp::kTimeLag, "slot trigger in cycle %" PRId64 " for sample %" PRId64,
                  cycle, want.t);
      const kp::ChannelConfig& set = config_at[static_cast<size_t>(want.t + 1)];
      const uint32_t ctrl = set.pack()[0];
      const kp::Bits& meta = metas[static_cast<size_t>(cycle + 1)];
      const uint64_t reasons = kp::meta_field(meta, slot, kp::kMetaReason, 12);
      const unsigned want_disabled = disabled_features(set);
      bench.check(((reasons >> kReasonPaddle) & 1u) == ((ctrl >> kPaddleBit) & 1u),
                  "PADDLE of the trigger at sample %" PRId64, want.t);
      bench.check(((reasons >> kReasonNonPos) & 1u) == (want_disabled & 1u),
                  "NONPOS of the trigger at sample %" PRId64 " with the total gate %s", want.t,
                  (want_disabled & 1u) ? "off" : "on");
      bench.check(kp::meta_field(meta, slot, kMetaTailSel, 2) == ((ctrl >> kTailSelLsb) & 3u),
                  "TAIL_SEL of the trigger at sample %" PRId64, want.t);
      const uint64_t want_record = kFitBuilt ? (ctrl >> kFitRecordBit) & 1u : 0u;
      bench.check(kp::meta_field(meta, slot, kMetaFitRecord, 1) == want_record,
                  "FIT_RECORD of the trigger at sample %" PRId64, want.t);
      const unsigned slot_finals = (finals[static_cast<size_t>(cycle + 1)] >> (slot * kNumFeat)) & 0xfffu;
      bench.check(slot_finals == (want_disabled | kFitFeatures), "final bits 0x%03x after the trigger at sample %"
                  PRId64 ", expected 0x%03x", slot_finals, want.t, want_disabled | kFitFeatures);

      // The corner: a set waiting when the event ended, held back by the trigger in flight
      while (next_take < takes.size() && takes[next_take] <= want.t + 1) ++next_take;
      if (next_take < takes.size() && want.end < want.t + kp::kFlightLast &&
          takes[next_take] == want.t + kp::kFlightLast + 1 &&
          records[static_cast<size_t>(want.end + 1 + kp::kArmLag)].pending) {
        ++overtaken;
      }
      if (bench.errors() > 20) bench.fatal("too many mismatches");
    }
    triggers += static_cast<int64_t>(matched);
  }

  std::printf("triggers %lld, sets held back by a trigger in flight %lld\n", static_cast<long long>(triggers),
              static_cast<long long>(overtaken));
  bench.check(triggers > 300, "only %lld triggers", static_cast<long long>(triggers));
  bench.check(overtaken > 50, "only %lld sets held back by a trigger in flight", static_cast<long long>(overtaken));
  return bench.finish();
}
