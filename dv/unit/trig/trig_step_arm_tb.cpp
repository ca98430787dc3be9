// Directed cases of the step arm: steep pulses on a tail before the re-arm,
// which arm and trigger on the tail's own level, slow pulses and noise in that
// wait, the field off, and the restorer following a baseline that starts far
// off while pulses keep arming
#include <cstdlib>

#include "kp_trig_tb.h"

namespace {

constexpr int kOffset = 100;
constexpr int kRound = 1200;
constexpr int kSecondDelay = 150;

kp::ChannelConfig step_config(std::mt19937_64& rng, bool step_arm) {
  kp::ChannelConfig config = kp::directed_config(rng);
  config.step_arm = step_arm;
  config.bl_log2 = 6;
  config.tail_guard = 128;
  config.arm_timeout = 10;
  return config;
}

kp::Scenario quiet_scenario(int64_t cycles, bool step_arm) {
  kp::Scenario scenario;
  scenario.cycles = cycles;
  scenario.shape.level = kOffset;
  scenario.shape.pulse_rate = 0;
  scenario.hold_min = 1;
  scenario.hold_max = 10;
  scenario.next_config = [step_arm](std::mt19937_64& rng) { return step_config(rng, step_arm); };
  return scenario;
}

// Each round a large pulse with a slow tail, then a second pulse while that
// tail still keeps the channel from re-arming. The indices where the second
// pulses start are kept for the checks.
kp::Scenario pair_scenario(int64_t cycles, bool step_arm, double rise_min, double rise_max, double amplitude,
                           std::vector<int64_t>& seconds) {
  kp::Scenario scenario = quiet_scenario(cycles, step_arm);
  scenario.shape.decay_min = 150;
  scenario.shape.decay_max = 200;
  scenario.steer = [&seconds, rise_min, rise_max, amplitude](int64_t cycle, kp::Stream& stream, bool&, bool&) {
    if (cycle < 3000) return;
    const int64_t phase = cycle % kRound;
    if (phase == 0) {
      stream.set_rise(0.7, 1.5);
      stream.add_pulse(0.5, 1500);
    }
    if (phase == kSecondDelay) {
      stream.set_rise(rise_min, rise_max);
      stream.add_pulse(0.5, amplitude);
      seconds.push_back(cycle + 1);
    }
  };
  return scenario;
}

// Second pulses that found the channel waiting for the re-arm
int waiting_at(const kp::SegmentResult& result, const std::vector<int64_t>& seconds, int64_t last_index) {
  int count = 0;
  for (int64_t start : seconds)
    if (start < last_index && result.model.waiting(start)) ++count;
  return count;
}

}  // namespace

int main(int argc, char** argv) {
  constexpr int64_t kCycles = 60000;
  kp::TrigBench tb(argc, argv, "trig_step_arm", 8 * (kCycles + 20));
  const int64_t last_index = kCycles - kp::kLiveLag - 1;

  // Steep pulses on a tail before the re-arm: each one arms, and the wait is live
  int64_t live_on = 0;
  {
    std::vector<int64_t> seconds;
    const kp::SegmentResult result = tb.run_segment(pair_scenario(kCycles, true, 0.7, 1.5, 800, seconds));
    const int waiting = waiting_at(result, seconds, last_index);
    const kp::ChannelModel& model = result.model;
    live_on = result.live_count;
    int triggered = 0;
    for (const kp::TriggerEvent& trigger : model.triggers()) triggered += model.waiting(trigger.arm);
    std::printf("steep, STEP_ARM on: %d of %zu second pulses in the wait, %" PRId64
                " arms and %d triggers there, %" PRId64 " live waiting indices\n",
                waiting, seconds.size(), model.arms_in_wait(), triggered, model.waits_live());
    tb.bench.check(triggered >= waiting, "%d triggers for %d steep pulses on the tails", triggered, waiting);
    tb.bench.check(waiting >= 30, "only %d second pulses arrived before the re-arm", waiting);
    tb.bench.check(model.arms_in_wait() >= waiting, "%" PRId64 " arms for %d steep pulses in the wait",
                   model.arms_in_wait(), waiting);
    tb.bench.check(model.waits_live() > 0 && model.waits_live() + model.arms_in_wait() == model.waits(),
                   "%" PRId64 " of %" PRId64 " waiting indices live", model.waits_live(), model.waits());
  }

  // The same with the field off: the level rule alone, so none of them arms
  // and the wait is dead
  {
    std::vector<int64_t> seconds;
    const kp::SegmentResult result = tb.run_segment(pair_scenario(kCycles, false, 0.7, 1.5, 800, seconds));
    const int waiting = waiting_at(result, seconds, last_index);
    const kp::ChannelModel& model = result.model;
    std::printf("steep, STEP_ARM off: %d second pulses in the wait, %" PRId64 " steep indices there, %" PRId64
                " arms, live %" PRId64 " against %" PRId64 " with the field on\n",
                waiting, model.steep_in_wait(), model.arms_in_wait(), result.live_count, live_on);
    tb.bench.check(waiting >= 30 && model.steep_in_wait() >= waiting, "%d second pulses and %" PRId64
                   " steep indices in the wait", waiting, model.steep_in_wait());
    tb.bench.check(model.arms_in_wait() == 0 && model.waits_live() == 0,
                   "%" PRId64 " arms and %" PRId64 " live indices in the wait with the field off",
                   model.arms_in_wait(), model.waits_live());
    tb.bench.check(result.live_count < live_on, "live %" PRId64 " with the field off, %" PRId64 " with it on",
                   result.live_count, live_on);
  }

  // Slow pulses in the wait: no sample rises by the threshold, so none arms
  {
    std::vector<int64_t> seconds;
    const kp::SegmentResult result = tb.run_segment(pair_scenario(kCycles, true, 30, 40, 300, seconds));
    const int waiting = waiting_at(result, seconds, last_index);
    const kp::ChannelModel& model = result.model;
    std::printf("slow, STEP_ARM on: %d second pulses in the wait, %" PRId64 " steep indices, %" PRId64 " arms\n",
                waiting, model.steep_in_wait(), model.arms_in_wait());
    tb.bench.check(waiting >= 30, "only %d slow pulses arrived before the re-arm", waiting);
    tb.bench.check(model.steep_in_wait() == 0 && model.arms_in_wait() == 0,
                   "%" PRId64 " steep indices and %" PRId64 " arms in the wait under slow pulses",
                   model.steep_in_wait(), model.arms_in_wait());
  }

  // Noise alone, and noise on a level 30 LSB up that keeps the channel from
  // re-arming after each pulse: 3 LSB of noise never rises 40 LSB in a sample
  {
    kp::Scenario scenario = quiet_scenario(kCycles, true);
    scenario.shape.decay_min = 10;
    scenario.shape.decay_max = 20;
    int raised = 0;
    scenario.steer = [&raised](int64_t cycle, kp::Stream& stream, bool&, bool&) {
      if (cycle < 3000) return;
      const int64_t phase = cycle % 4000;
      if (phase == 0) stream.add_pulse(0.5, 1000);
      if (phase == 30) stream.step_level(30);
      if (phase == 2000) stream.step_level(-30);
      if (phase == 30) ++raised;
    };
    const kp::SegmentResult result = tb.run_segment(scenario);
    const kp::ChannelModel& model = result.model;
    std::printf("noise: %d raised levels, %" PRId64 " waiting indices, %" PRId64 " arms there, %zu triggers\n",
                raised, model.waits(), model.arms_in_wait(), model.triggers().size());
    tb.bench.check(model.waits() >= 10 * 1000, "only %" PRId64 " waiting indices under noise", model.waits());
    tb.bench.check(model.arms_in_wait() == 0, "%" PRId64 " arms on noise in the wait", model.arms_in_wait());
    tb.bench.check(model.triggers().size() <= static_cast<size_t>(raised + 1), "%zu triggers for %d pulses",
                   model.triggers().size(), raised + 1);
  }

  // Pulses at 2 Mcps from reset, where the baseline starts at 0 and the lane
  // at 100 LSB: the channel never re-arms at first, every pulse arms by its
  // step, and the tail hold must still let the restorer reach the lane
  {
    kp::Scenario scenario = quiet_scenario(kCycles * 2, true);
    scenario.shape.pulse_rate = 1.0 / 250;
    scenario.shape.amplitude_min = 300;
    scenario.shape.amplitude_max = 3000;
    scenario.shape.rise_min = 0.7;
    scenario.shape.rise_max = 1.5;
    scenario.shape.decay_min = 30;
    scenario.shape.decay_max = 50;
    const kp::SegmentResult result = tb.run_segment(scenario);
    const kp::ChannelModel& model = result.model;
    const double settled = model.fe().baseline_at(2 * kCycles - kp::kLiveLag - 1) / 64.0;
    std::printf("from reset at 2 Mcps: %" PRId64 " arms in the wait, baseline %.2f LSB at the end\n",
                model.arms_in_wait(), settled);
    tb.bench.check(model.arms_in_wait() >= 10, "only %" PRId64 " arms before the first re-arm",
                   model.arms_in_wait());
    tb.bench.check(std::fabs(settled - kOffset) < 2, "baseline %.2f LSB against a lane at %d", settled, kOffset);
  }

  tb.print_totals();
  return tb.bench.finish();
}
