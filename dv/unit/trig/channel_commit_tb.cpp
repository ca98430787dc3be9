// Commits right behind triggers of short events: each slot keeps the set in
// effect at its trigger, even when the event ends before the trigger reaches
// the integrators
#include "../fe/kp_fe_check.h"
#include "Vdut.h"
#include "kp_slot_meta.h"
#include "kp_tb.h"
#include "kp_trig_model.h"

namespace {

constexpr int kReasonNonPos = 4;
constexpr int kReasonPaddle = 11;
constexpr int kMetaTailSel = 66;
constexpr int kNumFeat = 8;
constexpr int kPaddleBit = 1;
constexpr int kTailSelLsb = 8;

struct Record {
  bool slot_free = false;
  bool pending = false;
  int64_t commit_edge = 0;
  size_t shadow = 0;
  bool take = false;
};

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
    dut.rst_n = 0;
    dut.cfg_pending = 0;
    dut.slot_release = 0;
    dut.status_clear = 0;
    for (int i = 0; i < 3; ++i) bench.tick();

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
    std::vector<kp::ChannelConfig> shadows(1, make_config());
    std::vector<kp::Sample> samples;
    std::vector<Record> records(static_cast<size_t>(kCycles) + 2);
    std::vector<std::pair<int64_t, int>> trigger_slots;
    std::vector<kp::Bits> metas(static_cast<size_t>(kCycles) + 2);
    std::vector<unsigned> finals(static_cast<size_t>(kCycles) + 2);
    bool pending = false;
    int64_t commit_edge = 0;
    int64_t release_at[2] = {-100, -100};
    bool was_live = false;

    dut.rst_n = 1;
    for (int64_t k = 0; k <= kCycles; ++k) {
      const int64_t cycle = k - 1;
      const kp::Sample sample = stream.next();
      samples.push_back(sample);
      dut.s_adc_data = static_cast<uint16_t>(sample.x & 0x3fff);
      dut.s_adc_valid = sample.valid;
      dut.s_adc_overrange = sample.overrange;

      // A commit as soon as the channel stops being live, which is mostly an
      // arm, so that a new set is waiting when the event ends
      const bool commit = cycle == 2 || (was_live && !dut.live);
      uint32_t release = 0;
      for (int slot = 0; slot < 2; ++slot) {
        if (release_at[slot] == cycle) release |= 1u << slot;
      }

      kp::put(dut.cfg_shadow, shadows.back().pack());
      dut.cfg_pending = pending;
      dut.run = 1;
      dut.slot_release = release;
      dut.time_lagged = 0;
      bench.settle();
      const bool take = dut.cfg_take;
      if (cycle >= 0) {
        Record& record = records[static_cast<size_t>(cycle)];
        record.slot_free = (dut.slot_busy & 3u) != 3u;
        record.pending = pending;
        record.commit_edge = commit_edge;
        record.shadow = shadows.size() - 1;
        record.take = take;
      }
      for (int slot = 0; slot < 2; ++slot) {
        if ((dut.slot_trigger >> slot) & 1u) trigger_slots.push_back({cycle, slot});
        if ((dut.slot_close >> slot) & 1u) release_at[slot] = cycle + 1 + static_cast<int64_t>(rng() % 5);
      }
      was_live = dut.live;
      const bool still_pending = pending && !take;
      if (commit && !still_pending) commit_edge = k;
      pending = still_pending || commit;
      if (commit) shadows.push_back(make_config());

      bench.tick();
      metas[static_cast<size_t>(k)] = kp::get(dut.slot_meta, 2 * kp::kMetaWidth);
      finals[static_cast<size_t>(k)] = dut.slot_final;
    }

    // Reference: takes, and the set in effect at every index
    kp::ChannelModel model(kp::reset_config());
    std::vector<kp::ChannelConfig> config_at;
    const int64_t last_index = kCycles - kp::kLiveLag - 1;
    for (int64_t n = 0; n <= last_index; ++n) {
      const Record& at_arm = records[static_cast<size_t>(n + kp::kArmLag)];
      kp::IndexInputs in;
      in.sample = samples[static_cast<size_t>(n)];
      in.run = true;
      in.slot_free = at_arm.slot_free;
      in.pending = at_arm.pending;
      in.commit_edge = at_arm.commit_edge;
      in.shadow = shadows[at_arm.shadow];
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
      if (matched >= trigger_slots.size()) break;
      const int64_t cycle = trigger_slots[matched].first;
      const int slot = trigger_slots[matched].second;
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
      const unsigned slot_finals = (finals[static_cast<size_t>(cycle + 1)] >> (slot * kNumFeat)) & 0xffu;
      bench.check(slot_finals == want_disabled, "final bits 0x%02x after the trigger at sample %" PRId64
                  ", expected 0x%02x", slot_finals, want.t, want_disabled);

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
